  // Requests of four kinds under one txn for the four sectors of one line. Agent X holds every
  // sector with a read-shared whose acknowledge it keeps back and then sends in one message, so
  // the requester's waiting requests are woken together. The lost copy is taken by a read-own of
  // Y that waits on the sector ahead of the upgrade. The variant puts the read-shared or read-own
  // sector behind Y's read-own as well, so that it is woken with the lost upgrade instead.
  localparam longint MIX_BASE = 294912;
  localparam longint MIX_FILL_BASE = 393216;
  localparam int MIX_KINDS = 4;
  localparam int MIX_SHARED = 0;
  localparam int MIX_OWN = 1;
  localparam int MIX_HELD = 2;
  localparam int MIX_LOST = 3;

  int mix_sector[MIX_KINDS];

  // the sector of each kind for one of the 24 orders
  function automatic void mix_place(input int order_index);
    int left[$] = '{0, 1, 2, 3};
    int rest = order_index;
    for (int kind = 0; kind < MIX_KINDS; kind++) begin
      int radix = MIX_KINDS - kind;
      int pick = rest % radix;
      rest /= radix;
      mix_sector[kind] = left[pick];
      left.delete(pick);
    end
  endfunction

  function automatic logic [3:0] mix_mask(input int kind);
    return 4'(1 << mix_sector[kind]);
  endfunction

  function automatic string mix_kind_name(input int kind);
    case (kind)
      MIX_SHARED: return "read-shared";
      MIX_OWN: return "read-own";
      MIX_HELD: return "upgrade of a held copy";
      default: return "upgrade of a lost copy";
    endcase
  endfunction

  function automatic void mix_hold(input int agent, input bit on);
    knobs[agent].ack_hold = on;
    knobs[agent].ack_pass_txn = -1;
    knobs[agent].ack_pass_count = 0;
  endfunction

  task automatic mix_settle(input string where);
    bit done;
    wait_all_quiet(20000, done);
    expect_that(done, $sformatf("%s: work still open, busy agents%s", where, busy_agents()));
    if (!done) finish_stuck();
  endtask

  // With starve set, the requester sends the kinds of first_kinds and the lost upgrade while
  // the sectors are held, and the others only after every other agent but X has taken every
  // transaction entry with read-shareds of other lines, outside the requester's filter set. X's
  // acknowledge then wakes the first requests while the later ones wait for an entry, and the
  // acknowledges of the other agents end the wait of both.
  task automatic mix_round(input int round, input int order_index, input int offset, input int variant,
                           input bit starve, input logic [2:0] first_kinds);
    int requester = round % AGENTS;
    int x = (round + 1) % AGENTS;
    int y = (round + 2) % AGENTS;
    logic [BKH_LINE_W-1:0] line = window_line(MIX_BASE + round);
    logic [3:0] all = 4'hf;
    logic [3:0] behind_y;
    logic [MIX_KINDS-1:0] early = starve ? {1'b1, first_kinds} : '1;
    int grants_before;
    int snoops_before;
    int y_grants;
    int waited;
    int lowest = 0;
    string where;
    mix_place(order_index);
    for (int kind = 0; kind < MIX_KINDS; kind++) if (mix_sector[kind] == 0) lowest = kind;
    behind_y = mix_mask(MIX_LOST);
    if (variant == 1 || variant == 3) behind_y |= mix_mask(MIX_OWN);
    if (variant == 2 || variant == 3) behind_y |= mix_mask(MIX_SHARED);
    where = $sformatf("round %0d (sectors %0d %0d %0d %0d, lowest %s, behind Y %b, offset %0d, starve %0d %b)",
                      round, mix_sector[MIX_SHARED], mix_sector[MIX_OWN], mix_sector[MIX_HELD],
                      mix_sector[MIX_LOST], mix_kind_name(lowest), behind_y, offset, starve, early);

    // holders: Y in M on the read-shared sector, X and Y sharing the read-own sector, X and the
    // requester sharing both upgrade sectors
    order(x, CMD_REQUEST, line, mix_mask(MIX_OWN) | mix_mask(MIX_HELD) | mix_mask(MIX_LOST), BKH_REQ_RD_SHARED);
    mix_settle(where);
    order(requester, CMD_REQUEST, line, mix_mask(MIX_HELD) | mix_mask(MIX_LOST), BKH_REQ_RD_SHARED);
    mix_settle(where);
    order(y, CMD_REQUEST, line, mix_mask(MIX_SHARED), BKH_REQ_RD_OWN);
    mix_settle(where);
    order(y, CMD_REQUEST, line, mix_mask(MIX_OWN), BKH_REQ_RD_SHARED);
    mix_settle(where);

    // blockers with their acknowledges kept back
    @(negedge clk);
    mix_hold(x, 1);
    mix_hold(y, 1);
    // one acknowledge of X wakes its sectors in one cycle, separate ones a cycle apart
    knobs[x].ack_merge = round % 2 == 0;
    knobs[y].ack_merge = 1;
    order(x, CMD_DROP, line, all);
    order(x, CMD_REQUEST, line, all, BKH_REQ_RD_SHARED);
    repeat (20) @(posedge clk);
    order(y, CMD_DROP, line, behind_y);
    order(y, CMD_REQUEST, line, behind_y, BKH_REQ_RD_OWN);
    repeat (60) @(posedge clk);

    // the four requests under one txn, in an order that turns with the round
    grants_before = got_grants[requester];
    snoops_before = got_snoops[requester];
    mix_ask(round, requester, line, early);
    if (starve) begin
      mix_fill(round, requester, x);
      mix_ask(round, requester, line, ~early);
    end
    expect_that(commands[requester].size() == 0 && got_grants[requester] == grants_before,
                $sformatf("%s: the requests were not all sent, or one was granted before the wake", where));

    // X's acknowledge wakes Y's read-own and the requester's sectors that it held, and Y's
    // acknowledge, let go some cycles after Y's grant, wakes the rest
    y_grants = got_grants[y];
    @(negedge clk);
    mix_hold(x, 0);
    if (starve) begin
      repeat (40) @(negedge clk);
      for (int a = 0; a < AGENTS; a++) if (a != y) mix_hold(a, 0);
    end
    waited = 0;
    while (got_grants[y] == y_grants && waited < 4000) begin
      @(negedge clk);
      waited++;
    end
    expect_that(got_grants[y] != y_grants, $sformatf("%s: Y never granted", where));
    repeat (offset) @(negedge clk);
    mix_hold(y, 0);
    mix_settle(where);
    knobs[x].ack_merge = 0;
    knobs[y].ack_merge = 0;
    expect_that(got_grants[requester] - grants_before >= MIX_KINDS,
                $sformatf("%s: %0d grants for %0d requests", where, got_grants[requester] - grants_before,
                          MIX_KINDS));
    expect_that(got_snoops[requester] > snoops_before,
                $sformatf("%s: the requester's copy of sector %0d was never taken", where, mix_sector[MIX_LOST]));
  endtask

  task automatic mix_ask(input int round, input int requester, input logic [BKH_LINE_W-1:0] line,
                         input logic [MIX_KINDS-1:0] kinds);
    for (int i = 0; i < MIX_KINDS; i++) begin
      int kind = (i + round) % MIX_KINDS;
      bkh_req_op_e op = kind == MIX_SHARED ? BKH_REQ_RD_SHARED : kind == MIX_OWN ? BKH_REQ_RD_OWN :
          BKH_REQ_UPGRADE;
      if (kinds[kind]) order(requester, CMD_REQUEST, line, mix_mask(kind), op);
    end
    repeat (30) @(posedge clk);
  endtask

  task automatic mix_fill(input int round, input int requester, input int x);
    int fillers = AGENTS - 2;
    int each = CFG.txns / fillers + 4;
    int index = 0;
    int waited = 0;
    bit sent;
    for (int a = 0; a < AGENTS; a++) begin
      if (a == requester || a == x) continue;
      mix_hold(a, 1);
      for (int i = 0; i < each; i++) begin
        int set = (round + 1 + index % 15) % 16;
        longint fill = MIX_FILL_BASE + 16 * (longint'(round) * 32 + index / 15) + set;
        order(a, CMD_REQUEST, window_line(fill), 4'b0001 << (index % 4), BKH_REQ_RD_SHARED);
        index++;
      end
    end
    do begin
      @(posedge clk);
      waited++;
      sent = 1;
      for (int a = 0; a < AGENTS; a++) if (commands[a].size() != 0) sent = 0;
    end while (!sent && waited < 5000);
    expect_that(sent, $sformatf("round %0d: the filling requests were not all sent", round));
    repeat (100) @(posedge clk);
  endtask

  // random traffic of every agent on one more line than a filter set has ways, all in one set,
  // with single sectors on half the agents, so most requests join a txn that is already open and
  // many wait for a way
  task automatic mix_random(input int cycles);
    longint requests_before = bkh_ref_stat("requests");
    longint stop_at;
    bit done;
    for (int a = 0; a < AGENTS; a++) begin
      random_agent(a, MIX_BASE + 4096, CFG.sf_ways + 1, 100);
      knobs[a].line_stride = CFG.sf_sets;
      knobs[a].weight_rd_shared = 3;
      knobs[a].weight_rd_own = 3;
      knobs[a].weight_upgrade = 3;
      knobs[a].weight_writeback = 2;
      knobs[a].weight_drop = 1;
      knobs[a].single_sector = a % 2 == 0;
      knobs[a].max_outstanding = 4;
      knobs[a].txn_limit = 4;
      knobs[a].ack_split = a % 3 == 1;
      knobs[a].ack_merge = a % 3 == 2;
      knobs[a].ack_delay = 8;
      knobs[a].snoop_delay = 8;
      knobs[a].victim_delay = 3;
    end
    stop_at = cycle + cycles;
    while (cycle < stop_at) @(posedge clk);
    for (int a = 0; a < AGENTS; a++) knobs[a].enable = 0;
    wait_all_quiet(40000, done);
    expect_that(done, $sformatf("random phase: requests still open, busy agents%s", busy_agents()));
    if (!done) finish_stuck();
    figure("txn_mix_random_requests", real'(bkh_ref_stat("requests") - requests_before));
    // every new line of the set evicts one, so a request takes far longer than on lines that stay
    expect_that(bkh_ref_stat("requests") - requests_before > longint'(cycles) / 50,
                $sformatf("only %0d requests in the random phase", bkh_ref_stat("requests") - requests_before));
  endtask

  task automatic test_txn_mix(input int cycles);
    int round = 0;
    int passes;
    if (!$value$plusargs("passes=%d", passes)) passes = 2;
    for (int a = 0; a < AGENTS; a++) begin
      knobs[a].ack_delay = 3;
      knobs[a].snoop_delay = 8;
      knobs[a].victim_delay = 0;
    end
    mem_knobs.read_min = 10;
    mem_knobs.read_max = 40;
    mem_knobs.write_min = 10;
    mem_knobs.write_max = 40;
    bkh_ref_release(cycle);
    for (int pass = 0; pass < passes; pass++)
      for (int order_index = 0; order_index < 24; order_index++) begin
        mix_round(round, order_index, (order_index + 3 * pass) % 7, (order_index + pass) % 4,
                  (order_index / 4 + pass) % 2 == 1, 3'((order_index + pass) % 6 + 1));
        round++;
      end
    figure("txn_mix_rounds", real'(round));
    mix_random(cycles);
  endtask
