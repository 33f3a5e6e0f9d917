  // operations that meet on one line or one sector in consecutive cycles

  // Per-sector order at the ports. A sector is granted to one agent at a time, from its grant to
  // its acknowledge. Waiters are served in the order the directory decided them, which the ports
  // show only in part. A request with one sector granted was decided by then, with its other
  // sectors on their wait lists, so a request accepted later must not be granted those sectors
  // first. With pipe_slack set, a request accepted more than pipe_slack cycles before another
  // agent's request for the same sector must also be granted first, which holds only while
  // requests are decided within pipe_slack cycles of their acceptance, as on a lightly loaded
  // home. A request whose txn still has sectors granted and unacknowledged is held until their
  // acknowledges, and the agent's later requests with it, so such a request counts as arrived
  // only from the last of them.
  typedef struct {
    int     holder[4];
    longint waiting[AGENTS_MAX * 4];
    longint latest[AGENTS_MAX * 4];
    longint decided[AGENTS_MAX * 4];
    longint last_event;
    int     last_agent;
  } pipe_line_t;

  bit         pipe_watch;
  int         pipe_slack;
  pipe_line_t pipe_lines[int];
  int         pipe_req_line[AGENTS_MAX][BKH_REQ_IDS];
  bit [3:0]   pipe_pending[AGENTS_MAX][BKH_REQ_IDS];
  bit [3:0]   pipe_unacked[AGENTS_MAX][BKH_REQ_IDS];
  bit         pipe_clash[AGENTS_MAX][BKH_REQ_IDS];
  longint     pipe_clash_at[AGENTS_MAX][BKH_REQ_IDS];
  int         pipe_clashing[AGENTS_MAX];
  longint     pipe_clash_from[AGENTS_MAX];
  int         pipe_snoop_line[AGENTS_MAX][256];
  longint     pipe_snoop_sent[AGENTS_MAX][256];
  longint     pipe_grant_at[AGENTS_MAX][BKH_REQ_IDS][4];

  int     pipe_order_errors;
  int     pipe_grants_checked;
  int     pipe_decided_checked;
  longint pipe_worst_lead;
  longint pipe_close_events;
  longint pipe_worst_snoop;
  longint pipe_worst_ack;

  // snoops of one agent for one line, to find the rounds that back-invalidated their victim
  int                    pipe_victim_holder = -1;
  logic [BKH_LINE_W-1:0] pipe_victim_line;
  int                    pipe_victim_snoops;

  // first port event of each kind and agent since the round was armed, 0 until seen
  longint pipe_req_at[AGENTS_MAX];
  longint pipe_wb_at[AGENTS_MAX];
  longint pipe_ack_at[AGENTS_MAX];
  longint pipe_answer_at[AGENTS_MAX];

  // pairs whose offsets the directed test sweeps
  localparam int PIPE_REQ_SAME = 0;
  localparam int PIPE_REQ_OTHER = 1;
  localparam int PIPE_ACK_SAME = 2;
  localparam int PIPE_ACK_OTHER = 3;
  localparam int PIPE_WB_ANSWER = 4;
  localparam int PIPE_ANSWER_SAME = 5;
  localparam int PIPE_ANSWER_OTHER = 6;
  localparam int PIPE_EVICT_VICTIM = 7;
  localparam int PIPE_EVICT_OTHER = 8;
  localparam int PIPE_PAIRS = 9;

  int pipe_offsets[PIPE_PAIRS][7];
  int pipe_outside[PIPE_PAIRS];

  function automatic string pipe_pair_name(input int pair);
    case (pair)
      PIPE_REQ_SAME: return "two requests for one sector";
      PIPE_REQ_OTHER: return "two requests for different sectors of one line";
      PIPE_ACK_SAME: return "acknowledge of the previous transaction and a request for its sector";
      PIPE_ACK_OTHER: return "acknowledge of the previous transaction and a request for another sector";
      PIPE_WB_ANSWER: return "owner's write-back and its snoop response";
      PIPE_ANSWER_SAME: return "snoop response and a request for the snooped sector";
      PIPE_ANSWER_OTHER: return "snoop response and a request for another sector";
      PIPE_EVICT_VICTIM: return "request that evicts a line and a request for that line";
      default: return "request that evicts a line and a request for another line of the set";
    endcase
  endfunction

  function automatic void pipe_touch(input int line);
    pipe_line_t entry;
    if (pipe_lines.exists(line)) return;
    for (int s = 0; s < 4; s++) entry.holder[s] = 0;
    for (int i = 0; i < AGENTS_MAX * 4; i++) begin
      entry.waiting[i] = 0;
      entry.latest[i] = 0;
      entry.decided[i] = 0;
    end
    entry.last_event = -100;
    entry.last_agent = -1;
    pipe_lines[line] = entry;
  endfunction

  function automatic void pipe_error(input string text);
    pipe_order_errors++;
    if (pipe_order_errors <= 20) expect_that(0, text);
    else test_failures++;
  endfunction

  // same-line events of different agents within three cycles
  function automatic void pipe_line_event(input int line, input int agent);
    pipe_touch(line);
    if (cycle - pipe_lines[line].last_event <= 3 && pipe_lines[line].last_agent != agent) pipe_close_events++;
    pipe_lines[line].last_event = cycle;
    pipe_lines[line].last_agent = agent;
  endfunction

  function automatic void pipe_request(input int a, input bk_home_req_flit_t flit);
    int txn = int'(flit.txn);
    int line = int'(flit.line[BKH_WLINE_W-1:0]);
    if (txn >= BKH_REQ_IDS || flit.line[BKH_LINE_W-1:BKH_WLINE_W] != window_base) return;
    pipe_line_event(line, a);
    pipe_req_line[a][txn] = line;
    if (pipe_unacked[a][txn] != 0 && !pipe_clash[a][txn]) begin
      pipe_clash[a][txn] = 1;
      pipe_clash_at[a][txn] = cycle;
      if (pipe_clashing[a] == 0) pipe_clash_from[a] = cycle;
      pipe_clashing[a]++;
    end
    pipe_pending[a][txn] |= flit.mask;
    for (int s = 0; s < 4; s++)
      if (flit.mask[s]) begin
        pipe_lines[line].waiting[4 * a + s] = cycle;
        pipe_lines[line].latest[4 * a + s] = cycle;
        pipe_lines[line].decided[4 * a + s] = 0;
      end
  endfunction

  function automatic void pipe_grant(input int a, input bk_home_rsp_flit_t flit);
    int txn = int'(flit.txn);
    int line;
    logic [3:0] granted = flit.granted;
    longint accepted = 0;
    if (txn >= BKH_REQ_IDS || (pipe_pending[a][txn] & granted) != granted) return;
    line = pipe_req_line[a][txn];
    pipe_line_event(line, a);
    for (int s = 0; s < 4; s++) if (granted[s]) accepted = pipe_lines[line].waiting[4 * a + s];
    for (int s = 0; s < 4; s++) begin
      longint arrived;
      if (!granted[s]) continue;
      arrived = pipe_lines[line].waiting[4 * a + s];
      pipe_grants_checked++;
      if (pipe_lines[line].holder[s] != 0)
        pipe_error($sformatf("line %05h sector %0d granted to agent %0d txn %0d while agent %0d has it granted and unacknowledged",
                             line, s, a, txn, pipe_lines[line].holder[s] - 1));
      for (int b = 0; b < AGENTS; b++) begin
        longint other = pipe_lines[line].latest[4 * b + s];
        longint decided = pipe_lines[line].decided[4 * b + s];
        if (b == a || pipe_lines[line].waiting[4 * b + s] == 0) continue;
        if (decided != 0) pipe_decided_checked++;
        if (decided != 0 && arrived > decided)
          pipe_error($sformatf("line %05h sector %0d granted to agent %0d, accepted at cycle %0d, before agent %0d, whose request was decided by cycle %0d (another of its sectors granted) and still waits",
                               line, s, a, arrived, b, decided));
        if (pipe_clashing[b] != 0 && pipe_lines[line].waiting[4 * b + s] >= pipe_clash_from[b]) continue;
        if (arrived - other > pipe_worst_lead) pipe_worst_lead = arrived - other;
        if (pipe_slack >= 0 && arrived - other > pipe_slack)
          pipe_error($sformatf("line %05h sector %0d granted to agent %0d, accepted at cycle %0d, before agent %0d, accepted at cycle %0d (%0d at the latest) and still waiting",
                               line, s, a, arrived, b, pipe_lines[line].waiting[4 * b + s], other));
      end
      pipe_lines[line].holder[s] = a + 1;
      pipe_lines[line].waiting[4 * a + s] = 0;
      pipe_grant_at[a][txn][s] = cycle;
    end
    pipe_pending[a][txn] &= ~granted;
    pipe_unacked[a][txn] |= granted;

    // the sectors of the same request still waiting were decided with the granted ones
    for (int s = 0; s < 4; s++)
      if (pipe_pending[a][txn][s] && pipe_lines[line].decided[4 * a + s] == 0 &&
          pipe_lines[line].waiting[4 * a + s] == accepted)
        pipe_lines[line].decided[4 * a + s] = cycle;
  endfunction

  function automatic void pipe_ack(input int a, input int txn, input logic [3:0] mask);
    int line;
    if (txn >= BKH_REQ_IDS) return;
    line = pipe_req_line[a][txn];
    pipe_line_event(line, a);
    for (int s = 0; s < 4; s++) begin
      if (!mask[s]) continue;
      if (pipe_lines[line].holder[s] == a + 1) pipe_lines[line].holder[s] = 0;
      if (pipe_grant_at[a][txn][s] != 0 && cycle - pipe_grant_at[a][txn][s] > pipe_worst_ack)
        pipe_worst_ack = cycle - pipe_grant_at[a][txn][s];
      pipe_grant_at[a][txn][s] = 0;
    end
    pipe_unacked[a][txn] &= ~mask;

    // a request held for the acknowledges of its txn, and every later request of the agent, can
    // arrive from the last of them on
    if (pipe_clash[a][txn] && pipe_unacked[a][txn] == 0) begin
      pipe_clash[a][txn] = 0;
      pipe_clashing[a]--;
      for (int t = 0; t < BKH_REQ_IDS; t++) begin
        if (pipe_pending[a][t] == 0) continue;
        for (int s = 0; s < 4; s++) begin
          int other = pipe_req_line[a][t];
          if (pipe_pending[a][t][s] && pipe_lines[other].waiting[4 * a + s] >= pipe_clash_from[a])
            pipe_lines[other].latest[4 * a + s] = cycle;
        end
      end
      pipe_clash_from[a] = 0;
      for (int t = 0; t < BKH_REQ_IDS; t++)
        if (pipe_clash[a][t] && (pipe_clash_from[a] == 0 || pipe_clash_at[a][t] < pipe_clash_from[a]))
          pipe_clash_from[a] = pipe_clash_at[a][t];
    end
  endfunction

  always @(posedge clk)
    if (pipe_watch && rst_n)
      for (int a = 0; a < AGENTS; a++) begin
        if (agt_req_valid[a] && agt_req_ready[a]) begin
          if (agt_req[a].op == BKH_REQ_WRITEBACK) begin
            if (pipe_wb_at[a] == 0) pipe_wb_at[a] = cycle;
            if (agt_req[a].last) pipe_line_event(int'(agt_req[a].line[BKH_WLINE_W-1:0]), a);
          end else begin
            if (pipe_req_at[a] == 0) pipe_req_at[a] = cycle;
            if (agt_req[a].op != BKH_REQ_RELEASE) pipe_request(a, agt_req[a]);
          end
        end
        if (agt_rsp_valid[a] && agt_rsp_ready[a] && agt_rsp[a].last && agt_rsp[a].op == BKH_RSP_GRANT)
          pipe_grant(a, agt_rsp[a]);
        if (agt_snp_valid[a] && agt_snp_ready[a]) begin
          if (a == pipe_victim_holder && agt_snp[a].line == pipe_victim_line) pipe_victim_snoops++;
          pipe_snoop_line[a][agt_snp[a].id] = int'(agt_snp[a].line[BKH_WLINE_W-1:0]);
          pipe_snoop_sent[a][agt_snp[a].id] = cycle;
          pipe_line_event(int'(agt_snp[a].line[BKH_WLINE_W-1:0]), a);
        end
        if (agt_srsp_valid[a] && agt_srsp_ready[a]) begin
          if (agt_srsp[a].op == BKH_SRSP_COMPACK) begin
            if (pipe_ack_at[a] == 0) pipe_ack_at[a] = cycle;
            if (agt_srsp[a].last) pipe_ack(a, int'(agt_srsp[a].id), agt_srsp[a].mask);
          end else begin
            if (pipe_answer_at[a] == 0) pipe_answer_at[a] = cycle;
            if (agt_srsp[a].last && pipe_snoop_sent[a][agt_srsp[a].id] != 0) begin
              if (cycle - pipe_snoop_sent[a][agt_srsp[a].id] > pipe_worst_snoop)
                pipe_worst_snoop = cycle - pipe_snoop_sent[a][agt_srsp[a].id];
              pipe_snoop_sent[a][agt_srsp[a].id] = 0;
              pipe_line_event(pipe_snoop_line[a][agt_srsp[a].id], a);
            end
          end
        end
      end

  function automatic void pipe_arm();
    for (int a = 0; a < AGENTS_MAX; a++) begin
      pipe_req_at[a] = 0;
      pipe_wb_at[a] = 0;
      pipe_ack_at[a] = 0;
      pipe_answer_at[a] = 0;
    end
  endfunction

  function automatic void pipe_cover(input int pair, input longint first, input longint second);
    longint offset = second - first;
    if (first == 0 || second == 0) return;
    if (offset >= -3 && offset <= 3) pipe_offsets[pair][offset+3]++;
    else pipe_outside[pair]++;
  endfunction

  // one step of a round, a set number of negative edges from now
  localparam int PIPE_DO_REQUEST = 0;
  localparam int PIPE_DO_ACK = 1;
  localparam int PIPE_DO_SNOOP = 2;
  localparam int PIPE_DO_WRITEBACK = 3;

  int pipe_scheduled;

  task automatic pipe_later(input int delay, input int what, input int agent, input logic [BKH_LINE_W-1:0] line = '0,
                            input logic [3:0] mask = 4'h1, input bkh_req_op_e op = BKH_REQ_RD_SHARED);
    pipe_scheduled++;
    fork
      begin
        repeat (delay) @(negedge clk);
        pipe_scheduled--;
        case (what)
          PIPE_DO_REQUEST: order(agent, CMD_REQUEST, line, mask, op);
          PIPE_DO_ACK: knobs[agent].ack_hold = 0;
          PIPE_DO_SNOOP: knobs[agent].snp_stall = 0;
          default: knobs[agent].req_hold = 0;
        endcase
      end
    join_none
  endtask

  task automatic pipe_settle(input string where);
    bit done;
    while (pipe_scheduled != 0) @(posedge clk);
    wait_all_quiet(20000, done);
    expect_that(done, $sformatf("%s: requests still open after 20000 cycles, busy agents%s", where, busy_agents()));
    if (!done) finish_stuck();
  endtask

  task automatic pipe_take(input int agent, input logic [BKH_LINE_W-1:0] line, input logic [3:0] mask,
                           input bkh_req_op_e op, input string where);
    bit done;
    order(agent, CMD_REQUEST, line, mask, op);
    wait_idle(agent, 5000, done);
    expect_that(done, $sformatf("%s: agent %0d's setup request of line %h never completed", where, agent, line));
    if (!done) finish_stuck();
  endtask

  task automatic pipe_wait_snoop(input int agent, input string where);
    int waited = 0;
    while (!agt_snp_valid[agent] && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    expect_that(agt_snp_valid[agent], $sformatf("%s: no snoop to agent %0d in 2000 cycles", where, agent));
    if (!agt_snp_valid[agent]) finish_stuck();
    repeat (4) @(posedge clk);
    @(negedge clk);
  endtask

  // A read-own of the whole line by an agent outside the round ends it. It may snoop only agents
  // that can hold the line and must get the newest data.
  task automatic pipe_sweep(input int agent, input logic [BKH_LINE_W-1:0] line, input string where);
    pipe_settle(where);
    pipe_take(agent, line, 4'hf, BKH_REQ_RD_OWN, where);
  endtask

  function automatic int pipe_role(input int round, input int index);
    return (round * 4 + index) % AGENTS;
  endfunction

  // Several agents ask for one line, the first two offset by the round's offset and the others
  // spaced by it. The line is free, held in M by one agent, or shared by two of which one asks
  // for an upgrade.
  task automatic pipe_round_requests(input int round, input int pair, input int offset, input int variant);
    logic [BKH_LINE_W-1:0] line = window_line(262144 + 4 * round);
    int owner = pipe_role(round, 0);
    int sharer = pipe_role(round, 1);
    int first = pipe_role(round, 2);
    int second = variant == 2 ? owner : pipe_role(round, 3);
    int third = pipe_role(round, 4);
    int fourth = pipe_role(round, 5);
    int spare = pipe_role(round, 6);
    int spacing = offset < 0 ? -offset : offset;
    int start = 4;
    bkh_req_op_e second_op = variant == 2 ? BKH_REQ_UPGRADE : variant == 1 ? BKH_REQ_RD_SHARED : BKH_REQ_RD_OWN;
    string where = $sformatf("round %0d (%s, offset %0d, variant %0d, line %h)", round, pipe_pair_name(pair), offset,
                             variant, line);
    if (variant == 1) pipe_take(owner, line, 4'hf, BKH_REQ_RD_OWN, where);
    if (variant == 2) begin
      pipe_take(owner, line, 4'hf, BKH_REQ_RD_SHARED, where);
      pipe_take(sharer, line, 4'hf, BKH_REQ_RD_SHARED, where);
    end
    @(negedge clk);
    pipe_arm();
    pipe_later(start, PIPE_DO_REQUEST, first, line, pair == PIPE_REQ_SAME ? 4'b0001 : 4'b0010,
               variant == 0 ? BKH_REQ_RD_SHARED : BKH_REQ_RD_OWN);
    pipe_later(start + offset, PIPE_DO_REQUEST, second, line, pair == PIPE_REQ_SAME ? 4'b0011 : 4'b0001, second_op);
    pipe_later(start + 2 * spacing + 1, PIPE_DO_REQUEST, third, line, 4'b0110, BKH_REQ_RD_OWN);
    pipe_later(start + 3 * spacing + 1, PIPE_DO_REQUEST, fourth, line, 4'b1011, BKH_REQ_RD_SHARED);
    pipe_settle(where);
    pipe_cover(pair, pipe_req_at[first], pipe_req_at[second]);
    pipe_sweep(spare, line, where);
  endtask

  // The previous transaction's acknowledge, held until the round's offset from two requests of
  // other agents, one for a sector it holds and one for a free sector. In odd variants the agent
  // also asks for a free sector under the same txn, in variants 1 and 2 it acknowledges sector by
  // sector, and from variant 2 on its own request snooped an earlier owner.
  task automatic pipe_round_ack(input int round, input int offset, input int variant);
    logic [BKH_LINE_W-1:0] line = window_line(266240 + 4 * round);
    int previous = pipe_role(round, 0);
    int holder = pipe_role(round, 1);
    int same = pipe_role(round, 2);
    int other = pipe_role(round, 3);
    int spare = pipe_role(round, 4);
    int start = 6;
    int granted_before;
    int waited = 0;
    string where = $sformatf("round %0d (acknowledge, offset %0d, variant %0d, line %h)", round, offset, variant, line);
    if (variant >= 2) pipe_take(previous, line, 4'hf, BKH_REQ_RD_OWN, where);
    @(negedge clk);
    knobs[holder].ack_hold = 1;
    knobs[holder].ack_pass_count = 0;
    knobs[holder].ack_delay = 0;
    knobs[holder].ack_split = variant == 1 || variant == 2;
    granted_before = sectors_granted[holder];
    order(holder, CMD_REQUEST, line, 4'b0011, BKH_REQ_RD_OWN);
    while (sectors_granted[holder] < granted_before + 2 && waited < 5000) begin
      @(posedge clk);
      waited++;
    end
    expect_that(sectors_granted[holder] >= granted_before + 2, $sformatf("%s: the held transaction never granted", where));
    if (sectors_granted[holder] < granted_before + 2) finish_stuck();
    repeat (10) @(posedge clk);
    @(negedge clk);
    pipe_arm();
    pipe_later(start + offset, PIPE_DO_ACK, holder);
    pipe_later(start, PIPE_DO_REQUEST, same, line, 4'b0001, variant % 2 ? BKH_REQ_RD_SHARED : BKH_REQ_RD_OWN);
    pipe_later(start, PIPE_DO_REQUEST, other, line, 4'b0100, BKH_REQ_RD_OWN);
    if (variant % 2) pipe_later(start, PIPE_DO_REQUEST, holder, line, 4'b1000, BKH_REQ_RD_OWN);
    pipe_settle(where);
    knobs[holder].ack_delay = 3;
    knobs[holder].ack_split = 0;
    pipe_cover(PIPE_ACK_SAME, pipe_req_at[same], pipe_ack_at[holder]);
    pipe_cover(PIPE_ACK_OTHER, pipe_req_at[other], pipe_ack_at[holder]);
    pipe_sweep(spare, line, where);
  endtask

  // The owner's write-back, held in its channel, and the snoop of another agent's request, held
  // at the owner's snoop channel, released so that the write-back's first flit comes at the
  // round's offset from the snoop response
  task automatic pipe_round_writeback(input int round, input int offset, input int variant);
    logic [BKH_LINE_W-1:0] line = window_line(270336 + 4 * round);
    int owner = pipe_role(round, 0);
    int reader = pipe_role(round, 1);
    int other = pipe_role(round, 2);
    int spare = pipe_role(round, 3);
    int start = 4;
    logic [3:0] written = variant % 2 ? 4'b1111 : 4'b0011;
    string where = $sformatf("round %0d (write-back, offset %0d, variant %0d, line %h)", round, offset, variant, line);
    pipe_take(owner, line, 4'hf, BKH_REQ_RD_OWN, where);
    @(negedge clk);
    knobs[owner].req_hold = 1;
    knobs[owner].snp_stall = 100;
    knobs[owner].snoop_delay = 0;
    knobs[owner].victim_delay = 0;
    order(owner, CMD_WRITEBACK, line, written);
    repeat (4) @(negedge clk);
    order(reader, CMD_REQUEST, line, 4'b0001, variant >= 2 ? BKH_REQ_RD_SHARED : BKH_REQ_RD_OWN);
    pipe_wait_snoop(owner, where);
    pipe_arm();
    // the snoop is taken two edges after its release and answered on the next, and a released
    // write-back header is taken one edge after its release
    pipe_later(start, PIPE_DO_SNOOP, owner);
    pipe_later(start + offset + 1, PIPE_DO_WRITEBACK, owner);
    pipe_later(start + offset + 1, PIPE_DO_REQUEST, other, line, 4'b0100, BKH_REQ_RD_SHARED);
    pipe_settle(where);
    knobs[owner].snoop_delay = 3;
    pipe_cover(PIPE_WB_ANSWER, pipe_answer_at[owner], pipe_wb_at[owner]);
    pipe_sweep(spare, line, where);
  endtask

  // A snoop of the owner held at its snoop channel and released so that its response comes at
  // the round's offset from two requests, one for the snooped sector and one for another. In odd
  // variants the owner dropped its clean copy and answers I, which must clear it in the filter.
  task automatic pipe_round_answer(input int round, input int offset, input int variant);
    logic [BKH_LINE_W-1:0] line = window_line(274432 + 4 * round);
    int owner = pipe_role(round, 0);
    int reader = pipe_role(round, 1);
    int same = pipe_role(round, 2);
    int other = pipe_role(round, 3);
    int spare = pipe_role(round, 4);
    int start = 4;
    string where = $sformatf("round %0d (snoop response, offset %0d, variant %0d, line %h)", round, offset, variant,
                             line);
    if (variant % 2) begin
      pipe_take(owner, line, 4'hf, BKH_REQ_RD_SHARED, where);
      order(owner, CMD_DROP, line, 4'hf);
    end else begin
      pipe_take(owner, line, 4'hf, BKH_REQ_RD_OWN, where);
    end
    @(negedge clk);
    knobs[owner].snp_stall = 100;
    knobs[owner].snoop_delay = 0;
    order(reader, CMD_REQUEST, line, 4'b0001, variant >= 2 ? BKH_REQ_RD_OWN : BKH_REQ_RD_SHARED);
    pipe_wait_snoop(owner, where);
    pipe_arm();
    pipe_later(start, PIPE_DO_SNOOP, owner);
    pipe_later(start + offset + 1, PIPE_DO_REQUEST, same, line, 4'b0001, BKH_REQ_RD_OWN);
    pipe_later(start + offset + 1, PIPE_DO_REQUEST, other, line, 4'b0110, variant >= 2 ? BKH_REQ_RD_SHARED :
               BKH_REQ_RD_OWN);
    pipe_settle(where);
    knobs[owner].snoop_delay = 3;
    pipe_cover(PIPE_ANSWER_SAME, pipe_answer_at[owner], pipe_req_at[same]);
    pipe_cover(PIPE_ANSWER_OTHER, pipe_answer_at[owner], pipe_req_at[other]);
    pipe_sweep(spare, line, where);
  endtask

  // Eight lines fill the ways of a filter set one after another, so that the first filled is the
  // pseudo-LRU victim, then a request for a ninth line of the set meets, at the round's offset, a
  // request for the victim or for another line of the set
  int pipe_victim_snooped;

  task automatic pipe_round_evict(input int round, input int pair, input int offset);
    int set = 2048 + round;
    int ways = CFG.sf_ways;
    int holders[3] = '{pipe_role(round, 0), pipe_role(round, 1), pipe_role(round, 2)};
    int newcomer = pipe_role(round, 3);
    int asker = pipe_role(round, 4);
    int spare = pipe_role(round, 5);
    int start = 4;
    logic [BKH_LINE_W-1:0] victim = window_line(set + CFG.sf_sets);
    logic [BKH_LINE_W-1:0] target = pair == PIPE_EVICT_VICTIM ? victim : window_line(set + 2 * CFG.sf_sets);
    logic [BKH_LINE_W-1:0] fresh = window_line(set + (ways + 1) * CFG.sf_sets);
    string where = $sformatf("round %0d (%s, offset %0d, set %0h)", round, pipe_pair_name(pair), offset, set);
    for (int w = 0; w < ways; w++)
      pipe_take(holders[w % 3], window_line(set + (w + 1) * CFG.sf_sets), 4'b0101, BKH_REQ_RD_OWN, where);
    @(negedge clk);
    pipe_victim_holder = holders[0];
    pipe_victim_line = victim;
    pipe_victim_snoops = 0;
    pipe_arm();
    pipe_later(start, PIPE_DO_REQUEST, newcomer, fresh, 4'b0001, BKH_REQ_RD_OWN);
    pipe_later(start + offset, PIPE_DO_REQUEST, asker, target, 4'b0011,
               offset % 2 == 0 ? BKH_REQ_RD_OWN : BKH_REQ_RD_SHARED);
    pipe_settle(where);
    // only a back-invalidation snoops the victim while the request asks for another line
    if (pair == PIPE_EVICT_OTHER && pipe_victim_snoops != 0) pipe_victim_snooped++;
    pipe_victim_holder = -1;
    pipe_cover(pair, pipe_req_at[newcomer], pipe_req_at[asker]);
    pipe_sweep(spare, victim, where);
  endtask

  task automatic test_b2b_line();
    int passes;
    int first_pass;
    int round = 0;
    if (!$value$plusargs("passes=%d", passes)) passes = 1;
    if (!$value$plusargs("first_pass=%d", first_pass)) first_pass = 0;
    if (!$value$plusargs("slack=%d", pipe_slack)) pipe_slack = 16;
    for (int a = 0; a < AGENTS; a++) begin
      knobs[a].ack_delay = 3;
      knobs[a].snoop_delay = 3;
      knobs[a].victim_delay = 0;
    end
    mem_knobs.read_min = 10;
    mem_knobs.read_max = 30;
    mem_knobs.write_min = 10;
    mem_knobs.write_max = 30;
    bkh_ref_release(cycle);
    pipe_watch = 1;
    for (int pass = first_pass; pass < first_pass + passes; pass++)
      for (int offset = -3; offset <= 3; offset++) begin
        pipe_round_requests(round++, PIPE_REQ_SAME, offset, (offset + 3 + pass) % 3);
        pipe_round_requests(round++, PIPE_REQ_OTHER, offset, (offset + 4 + pass) % 3);
        pipe_round_ack(round++, offset, (offset + 3 + pass) % 4);
        pipe_round_evict(round++, PIPE_EVICT_VICTIM, offset);
        pipe_round_evict(round++, PIPE_EVICT_OTHER, offset);
      end
    for (int pass = first_pass; pass < first_pass + passes; pass++)
      for (int offset = -4; offset <= 4; offset++) begin
        pipe_round_writeback(round++, offset, (offset + 4 + pass) % 4);
        pipe_round_answer(round++, offset, (offset + 4 + pass) % 4);
      end
    pipe_watch = 0;

    // every offset from -3 to 3 of every pair seen at the ports
    for (int pair = 0; pair < PIPE_PAIRS; pair++) begin
      string seen = "";
      bit all = 1;
      for (int i = 0; i < 7; i++) begin
        seen = {seen, $sformatf(" %0d", pipe_offsets[pair][i])};
        if (pipe_offsets[pair][i] == 0) all = 0;
      end
      $display("%s: %s, rounds at offsets -3 to 3:%s, %0d outside", test_name, pipe_pair_name(pair), seen,
               pipe_outside[pair]);
      expect_that(all, $sformatf("%s: not every offset from -3 to 3 seen at the ports", pipe_pair_name(pair)));
    end
    figure("b2b_line_rounds", real'(round));
    figure("b2b_line_victim_snooped", real'(pipe_victim_snooped));
    figure("b2b_line_grants_checked", real'(pipe_grants_checked));
    figure("b2b_line_worst_lead", real'(pipe_worst_lead));
    figure("b2b_line_decided_waiters_checked", real'(pipe_decided_checked));
    expect_that(pipe_victim_snooped > 0, "no round back-invalidated the first line filled in its set");
    expect_that(pipe_grants_checked > 0, "no grant passed the order check");
  endtask

  // Random traffic of every agent on four lines of one page at the bench's highest rate, with
  // acknowledges and snoop answers after 0 to 3 cycles and flips of the page by one agent at a
  // time. Eight more lines in each of the sets of the first two lines, read and dropped by
  // directed commands, make the filter evict the hot lines. Every request is checked against the
  // completion bound of the specification with the bench's own open requests and latencies.
  localparam longint PIPE_RANDOM_BASE = 327680;
  localparam int PIPE_RANDOM_OPEN = 4;
  localparam int PIPE_SNOOP_LATENCY = 128;
  localparam int PIPE_MEMORY_LATENCY = 100;
  localparam int PIPE_ACK_LATENCY = 64;

  // the specification's bound with O requests open per agent and the bench's latencies
  function automatic longint pipe_bound(input longint open_per_agent);
    longint requests = longint'(AGENTS) * open_per_agent;
    longint snoop_rounds = (4 * longint'(CFG.txns + CFG.evicts) + CFG.snoops - 1) / CFG.snoops;
    longint read_rounds = (4 * longint'(CFG.txns) + CFG.axi_reads - 1) / CFG.axi_reads;
    longint write_rounds = (4 * longint'(CFG.txns + CFG.evicts + CFG.wbs) + CFG.axi_writes - 1) / CFG.axi_writes;
    longint memory_rounds = read_rounds > write_rounds ? read_rounds : write_rounds;
    longint flit_wait = 4 * longint'(AGENTS);
    longint unit = 64 + snoop_rounds * (PIPE_SNOOP_LATENCY + 16 * flit_wait) + 2 * memory_rounds * PIPE_MEMORY_LATENCY +
        PIPE_ACK_LATENCY + flit_wait;
    longint waits = (4 * requests + CFG.txns - 1) / CFG.txns + (requests + CFG.evicts - 1) / CFG.evicts +
        (4 * requests + CFG.sf_ways - 1) / CFG.sf_ways + AGENTS + 2;
    return waits * unit + 1000;
  endfunction

  longint pipe_read_at[1 << BKH_AXI_ID_W];
  longint pipe_worst_read;

  always @(posedge clk)
    if (pipe_watch && rst_n) begin
      if (axi_ar_valid && axi_ar_ready) pipe_read_at[axi_ar.id] = cycle;
      if (axi_r_valid && axi_r_ready && axi_r.last && pipe_read_at[axi_r.id] != 0) begin
        if (cycle - pipe_read_at[axi_r.id] > pipe_worst_read) pipe_worst_read = cycle - pipe_read_at[axi_r.id];
        pipe_read_at[axi_r.id] = 0;
      end
    end

  task automatic pipe_fillers(input longint stop_at);
    while (cycle < stop_at) begin
      int agent = $urandom_range(AGENTS - 1);
      longint set_line = PIPE_RANDOM_BASE + $urandom_range(1);
      logic [BKH_LINE_W-1:0] line = window_line(set_line + longint'(1 + $urandom_range(CFG.sf_ways - 1)) * CFG.sf_sets);
      repeat ($urandom_range(12, 4)) @(negedge clk);
      if (commands[agent].size() != 0) continue;
      order(agent, CMD_REQUEST, line, 4'b0001 << $urandom_range(3), BKH_REQ_RD_SHARED);
      order(agent, CMD_DROP, line, 4'hf);
    end
  endtask

  task automatic test_b2b_random(input int cycles);
    int segments = 3;
    int flippers[3] = '{0, AGENTS / 2, AGENTS - 1};
    longint bound;
    longint stop_at;
    longint requests;
    int flips = 0;
    int error_grants = 0;
    bit done;

    bit flips_on;
    bit fillers_on;
    if (!$value$plusargs("slack=%d", pipe_slack)) pipe_slack = -1;
    if (!$value$plusargs("flips=%d", flips_on)) flips_on = 1;
    if (!$value$plusargs("fillers=%d", fillers_on)) fillers_on = 1;
    bound = pipe_bound(PIPE_RANDOM_OPEN + 1 + BKH_PAGE_LINES);
    for (int a = 0; a < AGENTS; a++) begin
      random_agent(a, PIPE_RANDOM_BASE, 4, 100);
      knobs[a].weight_rd_shared = 3;
      knobs[a].weight_rd_own = 3;
      knobs[a].weight_upgrade = 2;
      knobs[a].weight_writeback = 3;
      knobs[a].weight_drop = 2;
      knobs[a].max_outstanding = PIPE_RANDOM_OPEN;
      knobs[a].txn_limit = 4;
      knobs[a].ack_split = a % 2;
      knobs[a].ack_delay = 3;
      knobs[a].snoop_delay = 3;
      knobs[a].victim_delay = 3;
      knobs[a].flip_base = PIPE_RANDOM_BASE;
      knobs[a].flip_lines = 4;
      knobs[a].flip_hold = 100;
    end
    mem_knobs.read_min = 10;
    mem_knobs.read_max = 40;
    mem_knobs.write_min = 10;
    mem_knobs.write_max = 40;
    bkh_ref_set_bound(bound);
    bkh_ref_release(cycle);
    $display("%s: completion bound %0d cycles with %0d requests open per agent", test_name, bound,
             PIPE_RANDOM_OPEN + 1 + BKH_PAGE_LINES);
    pipe_watch = 1;
    stop_at = cycle + cycles;
    if (fillers_on)
      fork
        pipe_fillers(stop_at);
      join_none

    // one flipping agent at a time, and a quiet gap before the next takes over, because software
    // never flips one page on two agents
    for (int segment = 0; segment < segments; segment++) begin
      @(negedge clk);
      knobs[flippers[segment]].weight_flip = flips_on;
      repeat (cycles / segments * 2 / 3) @(posedge clk);
      @(negedge clk);
      knobs[flippers[segment]].weight_flip = 0;
      repeat (cycles / segments / 3) @(posedge clk);
    end
    while (cycle < stop_at) @(posedge clk);
    for (int a = 0; a < AGENTS; a++) knobs[a].enable = 0;
    wait_all_quiet(40000, done);
    expect_that(done, $sformatf("requests still open 40000 cycles after the traffic stopped, busy agents%s",
                                busy_agents()));
    if (!done) finish_stuck();
    pipe_watch = 0;

    for (int a = 0; a < AGENTS; a++) begin
      flips += flips_done[a] + flips_failed[a];
      error_grants += got_error_grants[a];
    end
    requests = bkh_ref_stat("requests");
    figure("b2b_random_requests", real'(requests));
    figure("b2b_random_writebacks", real'(bkh_ref_stat("writebacks")));
    figure("b2b_random_snoops", real'(bkh_ref_stat("snoops")));
    figure("b2b_random_flips", real'(flips));
    figure("b2b_random_error_grants", real'(error_grants));
    figure("b2b_random_close_events", real'(pipe_close_events));
    figure("b2b_random_worst_latency", real'(bkh_ref_stat("worst_latency")));
    figure("b2b_random_bound", real'(bound));
    figure("b2b_random_worst_lead", real'(pipe_worst_lead));
    figure("b2b_random_decided_waiters_checked", real'(pipe_decided_checked));
    figure("b2b_random_bench_snoop_latency", real'(pipe_worst_snoop));
    figure("b2b_random_bench_ack_latency", real'(pipe_worst_ack));
    figure("b2b_random_bench_read_latency", real'(pipe_worst_read));
    expect_that(requests > longint'(cycles) / 10, $sformatf("only %0d requests in %0d cycles", requests, cycles));
    // every agent adds its own same-line events
    expect_that(pipe_close_events > longint'(cycles) * AGENTS / 36,
                $sformatf("only %0d same-line events within 3 cycles of the previous one in %0d cycles", pipe_close_events,
                          cycles));
    expect_that(!flips_on || (flips > 0 && error_grants > 0), $sformatf("%0d flips and %0d error grants", flips,
                                                                        error_grants));
    expect_that(bkh_ref_stat("writebacks") > 0 && bkh_ref_stat("snoops") > 0, "no write-back or no snoop");
    expect_that(pipe_grants_checked > 0 && pipe_decided_checked > 0,
                $sformatf("%0d grants and %0d decided waiters passed the order check", pipe_grants_checked,
                          pipe_decided_checked));
    expect_that(pipe_worst_snoop <= PIPE_SNOOP_LATENCY && pipe_worst_ack <= PIPE_ACK_LATENCY &&
                pipe_worst_read <= PIPE_MEMORY_LATENCY,
                $sformatf("the bench's latencies (snoop %0d, acknowledge %0d, read %0d) exceed what the bound assumes (%0d, %0d, %0d)",
                          pipe_worst_snoop, pipe_worst_ack, pipe_worst_read, PIPE_SNOOP_LATENCY, PIPE_ACK_LATENCY,
                          PIPE_MEMORY_LATENCY));
  endtask
