  // data-buffer room of agents that hold a channel, and messages that break two rules

  // ready monitor: a low ready under a valid flit may last 4 x agents cycles, except under a
  // write-back waiting for data-buffer room, which held_probe makes strict for one agent
  bit     held_watch;
  int     held_probe = -1;
  int     held_run[AGENTS][2];
  longint held_from[AGENTS][2];
  int     held_worst;
  string  held_worst_what;
  int     held_violations;

  always @(posedge clk)
    if (held_watch && rst_n)
      for (int a = 0; a < AGENTS; a++)
        for (int channel = 0; channel < 2; channel++) begin
          automatic bit stalled = channel == 0 ? agt_req_valid[a] && !agt_req_ready[a] :
              agt_srsp_valid[a] && !agt_srsp_ready[a];
          automatic bit writeback = channel == 0 && agt_req[a].op == BKH_REQ_WRITEBACK;
          automatic string what;
          if (!stalled) begin
            held_run[a][channel] = 0;
            continue;
          end
          if (held_run[a][channel] == 0) held_from[a][channel] = cycle;
          held_run[a][channel]++;
          if (writeback && a != held_probe) continue;
          what = $sformatf("agent %0d %s low under %s from cycle %0d", a,
                           channel == 0 ? "agt_req_ready" : "agt_srsp_ready",
                           channel == 0 ? flow_req_name(agt_req[a]) : flow_srsp_name(agt_srsp[a], 0),
                           held_from[a][channel]);
          if (held_run[a][channel] > held_worst) begin
            held_worst = held_run[a][channel];
            held_worst_what = what;
          end
          if (held_run[a][channel] == 4 * AGENTS + 1) begin
            held_violations++;
            if (held_violations <= 10)
              expect_that(0, $sformatf("%s for more than %0d cycles (Flow control)", what, 4 * AGENTS));
            else test_failures++;
          end
        end

  // budgets of an idle home: the Performance section's request to snoop (8) and R beat to grant
  // (4), the latter also for snoop data and, with request to AR (8), for the write side; every
  // stage may add one wait for a shared port of the Flow control section (4 x agents)
  function automatic int held_margin();
    return 4 * AGENTS;
  endfunction

  // what held_wait waits for
  localparam int HELD_SNOOP = 0;
  localparam int HELD_ANSWER = 1;
  localparam int HELD_GRANT = 2;
  localparam int HELD_SECTORS = 3;
  localparam int HELD_WB_VALID = 4;
  localparam int HELD_WB_TAKEN = 5;
  localparam int HELD_READ_TAKEN = 6;
  localparam int HELD_WB_ACK = 7;

  logic [BKH_LINE_W-1:0] held_read_line;

  function automatic bit held_seen(input int kind, input int agent, input int value);
    case (kind)
      HELD_SNOOP: return agt_snp_valid[agent] && agt_snp[agent].line == held_read_line;
      HELD_ANSWER: return agt_srsp_valid[agent] && agt_srsp_ready[agent] && agt_srsp[agent].op == BKH_SRSP_SNOOP &&
          agt_srsp[agent].last && int'(agt_srsp[agent].id) == value;
      HELD_GRANT: return agt_rsp_valid[agent] && agt_rsp[agent].op == BKH_RSP_GRANT;
      HELD_SECTORS: return sectors_granted[agent] >= value;
      HELD_WB_VALID: return agt_req_valid[agent] && agt_req[agent].op == BKH_REQ_WRITEBACK;
      HELD_WB_TAKEN: return agt_req_valid[agent] && agt_req_ready[agent] && agt_req[agent].op == BKH_REQ_WRITEBACK &&
          agt_req[agent].last;
      HELD_READ_TAKEN: return agt_req_valid[agent] && agt_req_ready[agent] && agt_req[agent].op == BKH_REQ_RD_SHARED &&
          agt_req[agent].line == held_read_line;
      default: return agt_rsp_valid[agent] && agt_rsp_ready[agent] && agt_rsp[agent].op == BKH_RSP_WB_ACK &&
          int'(agt_rsp[agent].txn) == value;
    endcase
  endfunction

  // a miss is reported with how late the event came, up to 3000 cycles more
  task automatic held_wait(input string what, input int limit, inout bit ok, output int waited,
                           input int kind, input int agent, input int value);
    bit seen = 0;
    waited = 0;
    if (!ok) return;
    while (!seen && waited < limit + 3000) begin
      @(posedge clk);
      waited++;
      seen = held_seen(kind, agent, value);
      if (!seen && waited == limit) expect_that(0, $sformatf("%s: not within %0d cycles", what, limit));
    end
    if (waited > limit) begin
      ok = 0;
      $display("%s: %s: %s", test_name, what, seen ? $sformatf("seen after %0d cycles", waited) :
               $sformatf("still not seen after %0d cycles", waited));
    end
  endtask

  // agent reader reads line z, which owner holds dirty, and agent writer writes line y back, both
  // bounded as on an idle home
  task automatic held_probe_run(input string tag, input string when, input int reader, input int owner,
                                input int writer, input logic [BKH_LINE_W-1:0] z, input logic [BKH_LINE_W-1:0] y);
    int margin = held_margin();
    int snoop_budget = 8 + margin;
    int answer_budget = knobs[owner].snoop_delay + 2 + 8 + 1 + margin;
    int grant_budget = 4 + margin;
    int flits_budget = 8 + 1 + margin;
    int ack_budget = 8 + 4 + mem_knobs.write_max + 4 + margin;
    int granted_before = sectors_granted[reader];
    held_read_line = z;
    knobs[writer].victim_delay = 0;
    held_probe = writer;
    fork
      begin
        bit ok = 1;
        int waited;
        longint at;
        int id;
        order(reader, CMD_REQUEST, z, 4'hf, BKH_REQ_RD_SHARED);
        held_wait($sformatf("%s: agent %0d's read-shared of %h taken", when, reader, z), 2 + margin, ok, waited,
                  HELD_READ_TAKEN, reader, 0);
        at = cycle;
        held_wait($sformatf("%s: snoop of agent %0d for agent %0d's read-shared of %h", when, owner, reader, z),
                  snoop_budget, ok, waited, HELD_SNOOP, owner, 0);
        if (ok) figure({test_name, "_", tag, "_request_to_snoop"}, real'(waited));
        id = int'(agt_snp[owner].id);
        held_wait($sformatf("%s: agent %0d's answer to snoop id %0d taken", when, owner, id), answer_budget, ok,
                  waited, HELD_ANSWER, owner, id);
        held_wait($sformatf("%s: first grant flit to agent %0d after the snoop data", when, reader), grant_budget,
                  ok, waited, HELD_GRANT, reader, 0);
        held_wait($sformatf("%s: grant of 1111 to agent %0d", when, reader), 8 + margin, ok, waited, HELD_SECTORS,
                  reader, granted_before + 4);
        if (ok) figure({test_name, "_", tag, "_read_latency"}, real'(cycle - at));
      end
      begin
        bit ok = 1;
        int waited;
        int txn;
        longint first;
        order(writer, CMD_WRITEBACK, y, 4'hf);
        held_wait($sformatf("%s: agent %0d's write-back of %h on its channel", when, writer, y), 20, ok, waited,
                  HELD_WB_VALID, writer, 0);
        first = cycle;
        txn = int'(agt_req[writer].txn);
        held_wait($sformatf("%s: agent %0d's write-back of %h taken whole", when, writer, y), flits_budget, ok,
                  waited, HELD_WB_TAKEN, writer, 0);
        if (ok) figure({test_name, "_", tag, "_writeback_flits"}, real'(cycle - first + 1));
        held_wait($sformatf("%s: acknowledge of agent %0d's write-back of %h", when, writer, y), ack_budget, ok,
                  waited, HELD_WB_ACK, writer, txn);
        if (ok) figure({test_name, "_", tag, "_writeback_to_ack"}, real'(cycle - first));
      end
    join
    held_probe = -1;
  endtask

  function automatic logic [BKH_LINE_W-1:0] held_data_line(input int index);
    return window_line(57344 + index);
  endfunction

  // agents 1 to 8 own seven lines each dirty, and agents 4 and 3 the lines of four probes
  task automatic held_setup(input int lines, output bit ok);
    int owners = AGENTS - 1;
    for (int n = 0; n < lines; n++) order(1 + n / (lines / owners), CMD_REQUEST, held_data_line(n), 4'hf,
                                          BKH_REQ_RD_OWN);
    for (int i = 0; i < 4; i++) begin
      order(4, CMD_REQUEST, held_data_line(64 + 2 * i), 4'hf, BKH_REQ_RD_OWN);
      order(3, CMD_REQUEST, held_data_line(65 + 2 * i), 4'hf, BKH_REQ_RD_OWN);
    end
    wait_all_quiet(20000, ok);
    expect_that(ok, $sformatf("owners' read-owns not done in 20000 cycles, busy agents%s", busy_agents()));
  endtask

  task automatic held_start(input int lines, output bit ok);
    mem_knobs.read_min = 40;
    mem_knobs.read_max = 40;
    mem_knobs.write_min = 40;
    mem_knobs.write_max = 40;
    bkh_ref_release(cycle);
    held_watch = 1;
    held_setup(lines, ok);
    if (!ok) return;
    held_probe_run("idle", "idle home", 2, 4, 3, held_data_line(66), held_data_line(67));
    wait_all_quiet(5000, ok);
    expect_that(ok, $sformatf("probe on the idle home not done, busy agents%s", busy_agents()));
  endtask

  // the holders raise their readies and everything must complete
  task automatic held_release(input int holders[$]);
    bit done;
    @(negedge clk);
    foreach (holders[h]) begin
      knobs[holders[h]].rsp_stall = 0;
      knobs[holders[h]].snp_stall = 0;
    end
    wait_all_quiet(20000, done);
    expect_that(done, $sformatf("work open 20000 cycles after the holders raised their readies, busy agents%s",
                                busy_agents()));
    if (!done) finish_stuck();
    $display("%s: longest low ready under a checked flit %0d cycles%s", test_name, held_worst,
             held_worst > 0 ? {", ", held_worst_what} : "");
    held_watch = 0;
  endtask

  function automatic void held_rsp_waits(input int holder, input int granted_before);
    expect_that(agt_rsp_valid[holder] && sectors_granted[holder] == granted_before,
                $sformatf("agent %0d %s during the probe, so its hold tested nothing", holder,
                          sectors_granted[holder] != granted_before ? "took grants" : "had no grant waiting"));
  endfunction

  // Agent 0 holds agt_rsp_ready low and read-owns the 56 dirty lines, whose snoop data waits for
  // its grants; agent 2's read of z and agent 3's write-back of y must go as on an idle home.
  task automatic test_snoop_data_held();
    int holder = 0;
    int lines = 56;
    int snoops_before = 0;
    int snoops = 0;
    bit ok;
    held_start(lines, ok);
    if (!ok) finish_stuck();

    for (int a = 1; a < AGENTS; a++) snoops_before += got_snoops[a];
    @(negedge clk);
    knobs[holder].rsp_stall = 100;
    for (int n = 0; n < lines; n++) order_txn(holder, held_data_line(n), 4'hf, BKH_REQ_RD_OWN, n);
    repeat (1500) @(posedge clk);
    for (int a = 1; a < AGENTS; a++) snoops += got_snoops[a];
    figure({test_name, "_holder_snoops"}, real'(snoops - snoops_before));

    held_probe_run("held", "agent 0 holding agt_rsp_ready with snoop data owed", 2, 4, 3, held_data_line(64),
                   held_data_line(65));
    held_rsp_waits(holder, 0);
    held_release('{holder});
    expect_that(sectors_granted[holder] == 4 * lines, $sformatf("agent %0d got %0d granted sectors of %0d", holder,
                                                               sectors_granted[holder], 4 * lines));
  endtask

  // The same with the owners' write-backs, held back until they have answered agent 0's snoops
  // with wbpend, so that their data waits for agent 0's grants. Every owner's write-back must be
  // taken and acknowledged while agent 0 holds.
  task automatic test_wb_data_held();
    int holder = 0;
    int lines = 56;
    int per_owner = lines / (AGENTS - 1);
    int flits_budget;
    longint start;
    bit ok;
    held_start(lines, ok);
    if (!ok) finish_stuck();

    @(negedge clk);
    for (int a = 1; a < AGENTS; a++) begin
      knobs[a].req_hold = 1;
      knobs[a].victim_delay = 0;
      knobs[a].command_room = 8 * per_owner;
    end
    for (int n = 0; n < lines; n++) order(1 + n / per_owner, CMD_WRITEBACK, held_data_line(n), 4'hf);
    repeat (100) @(posedge clk);
    knobs[holder].rsp_stall = 100;
    for (int n = 0; n < lines; n++) order_txn(holder, held_data_line(n), 4'hf, BKH_REQ_RD_OWN, n);
    repeat (400) @(posedge clk);
    @(negedge clk);
    for (int a = 1; a < AGENTS; a++) knobs[a].req_hold = 0;

    // every flit may wait once for a shared port, and each write-back once for its slots
    flits_budget = per_owner * (8 * (1 + held_margin()) + 1) + 8 + 4 + mem_knobs.write_max + 4 + held_margin();
    start = cycle;
    for (int a = 1; a < AGENTS; a++) begin
      while (!agent_idle(a) && cycle - start <= flits_budget) @(posedge clk);
      expect_that(agent_idle(a), $sformatf("agent %0d's write-backs, with wbpend data for agent %0d, not taken and acknowledged in %0d cycles while agent %0d holds agt_rsp_ready low",
                                           a, holder, flits_budget, holder));
    end
    figure({test_name, "_writebacks_done"}, real'(cycle - start));
    repeat (1000) @(posedge clk);

    held_probe_run("held", "agent 0 holding agt_rsp_ready with write-back data owed", 2, 4, 3, held_data_line(64),
                   held_data_line(65));
    held_rsp_waits(holder, 0);
    held_release('{holder});
    expect_that(sectors_granted[holder] == 4 * lines, $sformatf("agent %0d got %0d granted sectors of %0d", holder,
                                                               sectors_granted[holder], 4 * lines));
  endtask

  // Five agents hold agt_snp_ready low while agent 8 reads or read-owns the lines they hold dirty,
  // so that every snoop id of the holders waits. Then six agents hold both channels and read each
  // other's lines and 16 lines from memory each. Then agent 0 holds agt_rsp_ready with snoop data
  // owed while four agents hold agt_snp_ready. Each time agent 2's read of z and agent 3's
  // write-back of y must go as on an idle home. The probe's agents take no part in the held
  // traffic, so that nothing the probe needs waits for a held channel.
  task automatic test_snoop_room_held();
    int holders[$] = '{0, 1, 5, 6, 7};
    int requesters[$] = '{8};
    bit ok;
    held_start(0, ok);
    if (!ok) finish_stuck();
    held_snoops_owed("snoops", "five agents holding agt_snp_ready with snoops owed", holders, requesters, 0, 128,
                     held_data_line(64), held_data_line(65));

    holders = '{0, 1, 5, 6, 7, 8};
    requesters = {};
    held_snoops_owed("both", "six agents holding agt_snp_ready and agt_rsp_ready with snoops and reads owed", holders,
                     requesters, 16, 256, held_data_line(68), held_data_line(69));
    held_mixed(held_data_line(70), held_data_line(71));
  endtask

  // Agent 0 holds agt_rsp_ready with the snoop data of 44 lines owed, 176 of the 192 slots, while
  // agents 5 to 8 hold agt_snp_ready with the snoops of 40 lines owed. The probe's two messages
  // need eight slots more, so they meet no shortage unless the held snoops take room.
  task automatic held_mixed(input logic [BKH_LINE_W-1:0] z, input logic [BKH_LINE_W-1:0] y);
    string when = "agent 0 holding agt_rsp_ready with snoop data owed and agents 5 to 8 agt_snp_ready with snoops owed";
    int holders[$] = '{0, 5, 6, 7, 8};
    int base = 1024;
    int granted_before;
    int waiting;
    bit ok;

    for (int n = 0; n < 44; n++) order(1 + n / 11, CMD_REQUEST, held_data_line(base + n), 4'hf, BKH_REQ_RD_OWN);
    for (int n = 0; n < 40; n++) order(5 + n / 10, CMD_REQUEST, held_data_line(base + 64 + n), 4'hf,
                                       BKH_REQ_RD_OWN);
    wait_all_quiet(20000, ok);
    expect_that(ok, $sformatf("%s: owners' read-owns not done, busy agents%s", when, busy_agents()));
    if (!ok) finish_stuck();

    @(negedge clk);
    granted_before = sectors_granted[0];
    knobs[0].rsp_stall = 100;
    for (int h = 1; h < holders.size(); h++) knobs[holders[h]].snp_stall = 100;
    for (int n = 0; n < 40; n++) order(1, CMD_REQUEST, held_data_line(base + 64 + n), 4'hf,
                                       n % 2 ? BKH_REQ_RD_OWN : BKH_REQ_RD_SHARED);
    for (int n = 0; n < 44; n++) order(0, CMD_REQUEST, held_data_line(base + n), 4'hf, BKH_REQ_RD_OWN);
    repeat (1500) @(posedge clk);

    held_probe_run("mixed", when, 2, 4, 3, z, y);
    held_rsp_waits(0, granted_before);
    waiting = 0;
    for (int h = 1; h < holders.size(); h++) waiting += agt_snp_valid[holders[h]];
    expect_that(waiting > 0, $sformatf("%s: no snoop waited for a held agt_snp_ready during the probe", when));
    held_release(holders);
  endtask

  task automatic held_snoops_owed(input string tag, input string when, input int holders[$], input int requesters[$],
                                  input int reads, input int base, input logic [BKH_LINE_W-1:0] z,
                                  input logic [BKH_LINE_W-1:0] y);
    int lines = 10 * holders.size();
    int granted[AGENTS_MAX];
    int waiting = 0;
    bit ok;

    // the holders take ten lines each
    foreach (holders[h])
      for (int i = 0; i < 10; i++) order(holders[h], CMD_REQUEST, held_data_line(base + 10 * h + i), 4'hf,
                                         BKH_REQ_RD_OWN);
    wait_all_quiet(20000, ok);
    expect_that(ok, $sformatf("%s: holders' read-owns not done, busy agents%s", when, busy_agents()));
    if (!ok) finish_stuck();

    // the snoops wait with their room reserved before the holders' reads take memory data
    @(negedge clk);
    foreach (holders[h]) begin
      granted[holders[h]] = sectors_granted[holders[h]];
      knobs[holders[h]].snp_stall = 100;
      if (reads > 0) knobs[holders[h]].rsp_stall = 100;
    end
    for (int n = 0; n < lines; n++)
      order(requesters.size() != 0 ? requesters[n % requesters.size()] : holders[(n / 10 + 1) % holders.size()],
            CMD_REQUEST, held_data_line(base + n), 4'hf, n % 2 ? BKH_REQ_RD_OWN : BKH_REQ_RD_SHARED);
    repeat (300) @(posedge clk);
    foreach (holders[h])
      for (int i = 0; i < reads; i++)
        order(holders[h], CMD_REQUEST, held_data_line(base + 512 + reads * h + i), 4'hf, BKH_REQ_RD_SHARED);
    repeat (1200) @(posedge clk);

    held_probe_run(tag, when, 2, 4, 3, z, y);
    foreach (holders[h]) waiting += agt_snp_valid[holders[h]];
    expect_that(waiting > 0, $sformatf("%s: no snoop waited for a held agt_snp_ready during the probe", when));
    foreach (holders[h]) begin
      if (reads > 0)
        expect_that(agt_rsp_valid[holders[h]] && sectors_granted[holders[h]] == granted[holders[h]],
                    $sformatf("%s: agent %0d took grants or had none waiting during the probe", when, holders[h]));
    end
    held_release(holders);
    held_watch = 1;
  endtask

  // one message that breaks two rules of the error table is recorded once, with one of its codes
  typedef struct {
    string                 name;
    int                    port;
    int                    codes[2];
    logic [BKH_ADDR_W-1:0] address[2];
    // a code whose address the table leaves open
    bit                    any_address[2];
    int                    answer;
    bit                    early_flit;
  } once_case_t;

  // the first code that applies is recorded, in the order of the Errors section: a reserved op or
  // a zero mask of a read-shared, read-own or upgrade first, then the codes in this list
  function automatic int once_rank(input int code, input bit early_flit);
    int order[9] = '{BKH_ERR_REQ_ID, BKH_ERR_AGENT, BKH_ERR_WINDOW, BKH_ERR_FLIT, BKH_ERR_SNP_MATCH, BKH_ERR_ACK_MATCH,
                     BKH_ERR_WB_OWNER, BKH_ERR_RELEASE, BKH_ERR_SNP_DEVICE};
    if (early_flit && code == BKH_ERR_FLIT) return -1;
    foreach (order[i]) if (order[i] == code) return i;
    return 99;
  endfunction

  function automatic string once_codes(input logic [31:0] status);
    string text = "";
    for (int code = 1; code <= 12; code++) if (status[code]) text = {text, $sformatf(" %0d", code)};
    return text == "" ? " none" : text;
  endfunction

  task automatic once_check(input once_case_t item, input logic [31:0] count_before);
    logic [31:0] status;
    logic [31:0] count;
    logic [BKH_ADDR_W-1:0] address;
    int recorded = -1;
    int expected = once_rank(item.codes[0], item.early_flit) < once_rank(item.codes[1], item.early_flit) ?
        item.codes[0] : item.codes[1];
    read_first_error(status, count, address);
    for (int i = 0; i < 2; i++) if (status[12:0] == 13'(1 << item.codes[i])) recorded = i;
    expect_that(count == count_before + 1 && recorded >= 0,
                $sformatf("%s: ERR_COUNT +%0d and ERR_STATUS codes%s, expected +1 and exactly one of codes %0d and %0d",
                          item.name, count - count_before, once_codes(status), item.codes[0], item.codes[1]));
    if (recorded < 0) return;
    expect_that(item.codes[recorded] == expected,
                $sformatf("%s: code %0d recorded, expected %0d, the first that applies", item.name,
                          item.codes[recorded], expected));
    expect_that(int'(status[19:16]) == item.codes[recorded] && int'(status[23:20]) == item.port &&
                (item.any_address[recorded] || address == item.address[recorded]),
                $sformatf("%s: first error code %0d agent %0d address %h, expected %0d, %0d and %h", item.name,
                          status[19:16], status[23:20], address, item.codes[recorded], item.port,
                          item.address[recorded]));
  endtask

  function automatic once_case_t once_item(input string name, input int port, input int code_a,
                                           input logic [BKH_ADDR_W-1:0] address_a, input int code_b,
                                           input logic [BKH_ADDR_W-1:0] address_b, input int answer);
    once_case_t item;
    item.name = name;
    item.port = port;
    item.codes = '{code_a, code_b};
    item.address = '{address_a, address_b};
    item.any_address = '{0, 0};
    item.answer = answer;
    item.early_flit = 0;
    return item;
  endfunction

  function automatic bk_home_srsp_flit_t once_srsp(input int field, input int id, input logic [3:0] mask);
    bk_home_srsp_flit_t flit = '0;
    flit.agent = BKH_AGENT_W'(field);
    flit.op = BKH_SRSP_SNOOP;
    flit.id = BKH_SNP_ID_W'(id);
    flit.mask = mask;
    flit.last = 1'b1;
    return flit;
  endfunction

  // a one-sector write-back in two flits; a bad second flit names the wrong sector
  function automatic void once_writeback(input int port, input int field, input int txn,
                                         input logic [BKH_LINE_W-1:0] line, input bit bad_flit);
    bk_home_req_flit_t flit = manual_request(port, BKH_REQ_WRITEBACK, txn, line, 4'b0001);
    bit [511:0] data;
    bkh_ref_pattern(int'(line[BKH_WLINE_W-1:0]), 0, 7, data);
    flit.agent = BKH_AGENT_W'(field);
    for (int h = 0; h < 2; h++) begin
      flit.half = 1'(h);
      flit.sector = h == 1 && bad_flit ? 2'd1 : 2'd0;
      flit.last = h == 1;
      flit.data = data[256*h+:256];
      manual_req[port].push_back(flit);
    end
  endfunction

  // the message's answer and nothing else, and no memory write
  task automatic once_answer(input once_case_t item, input int txn, input logic [3:0] mask, input int writes_before);
    bk_home_rsp_flit_t head;
    int flits;
    bit data_ok;
    repeat (100) @(posedge clk);
    expect_that(manual_req[item.port].size() == 0 && manual_srsp[item.port].size() == 0,
                $sformatf("%s: not taken whole", item.name));
    if (item.answer != ANSWER_NONE) begin
      if (!take_message(item.port, '0, head, flits, data_ok)) begin
        expect_that(0, $sformatf("%s: not answered", item.name));
      end else begin
        if (item.answer == ANSWER_WB_ACK)
          expect_that(head.op == BKH_RSP_WB_ACK && int'(head.txn) == txn && int'(head.agent) == item.port && flits == 1,
                      $sformatf("%s: answered by op %0d agent %0d txn %0d in %0d flits, expected a write-back acknowledge of txn %0d",
                                item.name, head.op, head.agent, head.txn, flits, txn));
        else
          expect_that(head.op == BKH_RSP_GRANT && int'(head.txn) == txn && int'(head.agent) == item.port &&
                      head.status == BKH_ERR && head.granted == mask && head.excl == 0 && head.datamask == 0 &&
                      flits == 1,
                      $sformatf("%s: answered by op %0d txn %0d status %0d granted %b excl %b datamask %b in %0d flits, expected an error grant of %b",
                                item.name, head.op, head.txn, head.status, head.granted, head.excl, head.datamask,
                                flits, mask));
        if (head.op == BKH_RSP_GRANT && head.granted != 0) begin
          @(negedge clk) manual_srsp[item.port].push_back(manual_ack(item.port, int'(head.txn), head.granted));
          repeat (40) @(posedge clk);
        end
      end
    end
    for (int a = 0; a < AGENTS; a++) begin
      expect_that(manual_rsp[a].size() == 0 && manual_snp[a].size() == 0,
                  $sformatf("%s: agent %0d got %0d response and %0d snoop flits more", item.name, a,
                            manual_rsp[a].size(), manual_snp[a].size()));
      manual_rsp[a].delete();
      manual_snp[a].delete();
    end
    expect_that(memory.aw_count == writes_before, $sformatf("%s: %0d memory writes, expected none", item.name,
                                                            memory.aw_count - writes_before));
  endtask

  // agent 0 holds sectors 0 and 1 of the line, agent 1's read-own snoops it and agent 0 answers
  // with the flit given; the answer counts as I without data, so agent 1 is granted memory's data
  // and agent 0 has left the filter
  task automatic once_snoop_answer(input once_case_t item, input logic [BKH_LINE_W-1:0] line,
                                   input bk_home_srsp_flit_t answer, input int round);
    bk_home_snp_t snoop;
    logic [31:0] count_before;
    bit ok;
    int waited;
    @(negedge clk) manual_req[0].push_back(manual_request(0, BKH_REQ_RD_OWN, 5, line, 4'b0011));
    manual_serve(0, 5, line, 4'b0011, item.name, ok);
    if (!ok) return;
    repeat (40) @(posedge clk);
    clear_errors(count_before);
    for (int a = 0; a < AGENTS; a++) manual_snoops[a] = 0;

    @(negedge clk) manual_req[1].push_back(manual_request(1, BKH_REQ_RD_OWN, 9, line, 4'b0011));
    for (waited = 0; waited < 1000 && manual_snp[0].size() == 0; waited++) @(negedge clk);
    expect_that(manual_snp[0].size() == 1, $sformatf("%s: agent 0 got %0d snoops for agent 1's read-own", item.name,
                                                     manual_snp[0].size()));
    if (manual_snp[0].size() == 0) return;
    snoop = manual_snp[0].pop_front();
    expect_that(snoop.op == BKH_SNP_INV && snoop.line == line && snoop.mask == 4'b0011,
                $sformatf("%s: snoop op %0d line %h mask %b, expected a snoop-invalidate of 0011", item.name, snoop.op,
                          snoop.line, snoop.mask));
    answer.id = snoop.id;
    manual_srsp[0].push_back(answer);
    manual_serve(1, 9, line, 4'b0011, item.name, ok);
    if (!ok) return;
    repeat (40) @(posedge clk);
    expect_that(manual_srsp[0].size() == 0, $sformatf("%s: answer not taken", item.name));
    once_check(item, count_before);

    @(negedge clk) manual_req[2].push_back(manual_request(2, BKH_REQ_RD_OWN, 11, line, 4'b0011));
    manual_serve(2, 11, line, 4'b0011, item.name, ok);
    expect_that(manual_snoops[0] == 0 && manual_snoops[1] == 1,
                $sformatf("%s: agent 2's read-own snooped agent 0 %0d and agent 1 %0d times, expected 0 and 1",
                          item.name, manual_snoops[0], manual_snoops[1]));
    repeat (40) @(posedge clk);
    for (int a = 0; a < AGENTS; a++) begin
      expect_that(manual_rsp[a].size() == 0 && manual_snp[a].size() == 0,
                  $sformatf("%s: agent %0d got %0d response and %0d snoop flits more", item.name, a,
                            manual_rsp[a].size(), manual_snp[a].size()));
      manual_rsp[a].delete();
      manual_snp[a].delete();
    end
  endtask

  task automatic test_error_once();
    logic [BKH_LINE_W-1:0] outside = {window_base + BKH_BASE_W'(1), 20'h00040};
    logic [BKH_ADDR_W-1:0] outside_address = {outside, 8'h00};
    logic [31:0] count_before;
    once_case_t item;
    bk_home_srsp_flit_t flit;
    bk_home_req_flit_t request;
    int writes_before;
    int round = 0;
    take_over();

    // (a) nothing outstanding, a snoop response naming no snoop with kept_s outside its mask
    item = once_item("snoop response naming no snoop with kept_s 0010 outside mask 0001", 0, BKH_ERR_SNP_MATCH, '0,
                     BKH_ERR_FLIT, '0, ANSWER_NONE);
    clear_errors(count_before);
    writes_before = memory.aw_count;
    flit = once_srsp(0, 5, 4'b0001);
    flit.kept_s = 4'b0010;
    @(negedge clk) manual_srsp[0].push_back(flit);
    once_answer(item, 0, '0, writes_before);
    once_check(item, count_before);

    // (b) the answer to a snoop-invalidate with error set and wbpend outside its mask
    begin
      logic [BKH_LINE_W-1:0] line = window_line(36864 + 16 * round++);
      item = once_item("snoop response with error and wbpend 1000 outside mask 0011", 0, BKH_ERR_FLIT, '0,
                       BKH_ERR_SNP_DEVICE, {line, 8'h00}, ANSWER_NONE);
      flit = once_srsp(0, 0, 4'b0011);
      flit.error = 1'b1;
      flit.wbpend = 4'b1000;
      once_snoop_answer(item, line, flit, round);
    end

    // an acknowledge with another agent field that matches nothing
    item = once_item("acknowledge with agent field 3 of txn 40 mask 0100, nothing granted", 0, BKH_ERR_AGENT, '0,
                     BKH_ERR_ACK_MATCH, '0, ANSWER_NONE);
    clear_errors(count_before);
    writes_before = memory.aw_count;
    @(negedge clk) manual_srsp[0].push_back(manual_ack(3, 40, 4'b0100));
    once_answer(item, 0, '0, writes_before);
    once_check(item, count_before);

    // a snoop response with another agent field that names no snoop
    item = once_item("snoop response with agent field 2 naming no snoop", 0, BKH_ERR_AGENT, '0, BKH_ERR_SNP_MATCH, '0,
                     ANSWER_NONE);
    clear_errors(count_before);
    writes_before = memory.aw_count;
    @(negedge clk) manual_srsp[0].push_back(once_srsp(2, 5, 4'b0001));
    once_answer(item, 0, '0, writes_before);
    once_check(item, count_before);

    // a snoop response naming no snoop with error set; the line of error 11 has no snoop to come from
    item = once_item("snoop response naming no snoop with error set", 0, BKH_ERR_SNP_MATCH, '0, BKH_ERR_SNP_DEVICE, '0,
                     ANSWER_NONE);
    item.any_address[1] = 1;
    clear_errors(count_before);
    writes_before = memory.aw_count;
    flit = once_srsp(0, 6, 4'b0001);
    flit.error = 1'b1;
    @(negedge clk) manual_srsp[0].push_back(flit);
    once_answer(item, 0, '0, writes_before);
    once_check(item, count_before);

    // answers to a snoop-invalidate of 0011 that break two rules
    begin
      logic [BKH_LINE_W-1:0] line = window_line(36864 + 16 * round++);
      item = once_item("snoop response with mask 0001 for a snoop of 0011 and error set", 0, BKH_ERR_SNP_MATCH, '0,
                       BKH_ERR_SNP_DEVICE, {line, 8'h00}, ANSWER_NONE);
      flit = once_srsp(0, 0, 4'b0001);
      flit.error = 1'b1;
      once_snoop_answer(item, line, flit, round);
    end
    begin
      logic [BKH_LINE_W-1:0] line = window_line(36864 + 16 * round++);
      item = once_item("snoop response with kept_s 0001 to a snoop-invalidate and error set", 0, BKH_ERR_FLIT, '0,
                       BKH_ERR_SNP_DEVICE, {line, 8'h00}, ANSWER_NONE);
      flit = once_srsp(0, 0, 4'b0011);
      flit.kept_s = 4'b0001;
      flit.error = 1'b1;
      once_snoop_answer(item, line, flit, round);
    end
    begin
      logic [BKH_LINE_W-1:0] line = window_line(36864 + 16 * round++);
      item = once_item("snoop response with agent field 4 and kept_s 0001 to a snoop-invalidate", 0, BKH_ERR_AGENT, '0,
                       BKH_ERR_FLIT, '0, ANSWER_NONE);
      flit = once_srsp(4, 0, 4'b0011);
      flit.kept_s = 4'b0001;
      once_snoop_answer(item, line, flit, round);
    end

    // write-backs
    begin
      logic [BKH_LINE_W-1:0] line = window_line(36864 + 16 * round++);
      item = once_item("write-back from a non-owner with a second flit of sector 1", 2, BKH_ERR_WB_OWNER,
                       {line, 8'h00}, BKH_ERR_FLIT, {line, 8'h00}, ANSWER_WB_ACK);
      clear_errors(count_before);
      writes_before = memory.aw_count;
      @(negedge clk) once_writeback(2, 2, 7, line, 1);
      once_answer(item, 7, '0, writes_before);
      once_check(item, count_before);
    end
    begin
      logic [BKH_LINE_W-1:0] line = window_line(36864 + 16 * round++);
      item = once_item("write-back from a non-owner with agent field 5", 2, BKH_ERR_AGENT, {line, 8'h00},
                       BKH_ERR_WB_OWNER, {line, 8'h00}, ANSWER_WB_ACK);
      clear_errors(count_before);
      writes_before = memory.aw_count;
      @(negedge clk) once_writeback(2, 5, 8, line, 0);
      once_answer(item, 8, '0, writes_before);
      once_check(item, count_before);
    end
    item = once_item("write-back outside the window with agent field 5", 2, BKH_ERR_AGENT, outside_address,
                     BKH_ERR_WINDOW, outside_address, ANSWER_WB_ACK);
    clear_errors(count_before);
    writes_before = memory.aw_count;
    @(negedge clk) once_writeback(2, 5, 9, outside, 0);
    once_answer(item, 9, '0, writes_before);
    once_check(item, count_before);

    item = once_item("write-back outside the window with a second flit of sector 1", 3, BKH_ERR_WINDOW,
                     outside_address, BKH_ERR_FLIT, outside_address, ANSWER_WB_ACK);
    clear_errors(count_before);
    writes_before = memory.aw_count;
    @(negedge clk) once_writeback(3, 3, 10, outside, 1);
    once_answer(item, 10, '0, writes_before);
    once_check(item, count_before);

    // a release with another agent field of a line not owned, and a read outside the window with one
    begin
      logic [BKH_LINE_W-1:0] line = window_line(36864 + 16 * round++ + 3);
      int txn = BKH_FLIP_TXN_BASE + 3;
      item = once_item("release with agent field 1 of a line not owned", 0, BKH_ERR_AGENT, {line, 8'h00},
                       BKH_ERR_RELEASE, {line, 8'h00}, ANSWER_WB_ACK);
      clear_errors(count_before);
      writes_before = memory.aw_count;
      request = manual_request(0, BKH_REQ_RELEASE, txn, line, 4'hf);
      request.agent = 4'd1;
      @(negedge clk) manual_req[0].push_back(request);
      once_answer(item, txn, '0, writes_before);
      once_check(item, count_before);
    end
    item = once_item("read-shared outside the window with agent field 6", 4, BKH_ERR_AGENT, outside_address,
                     BKH_ERR_WINDOW, outside_address, ANSWER_ERROR_GRANT);
    clear_errors(count_before);
    writes_before = memory.aw_count;
    request = manual_request(4, BKH_REQ_RD_SHARED, 21, outside, 4'b0110);
    request.agent = 4'd6;
    @(negedge clk) manual_req[4].push_back(request);
    once_answer(item, 21, 4'b0110, writes_before);
    once_check(item, count_before);

    // requests whose first code drops them without an answer
    begin
      logic [BKH_LINE_W-1:0] line = window_line(36864 + 16 * round++);
      item = once_item("read-own of txn 200 with agent field 7", 5, BKH_ERR_REQ_ID, {line, 8'h00}, BKH_ERR_AGENT,
                       {line, 8'h00}, ANSWER_NONE);
      clear_errors(count_before);
      writes_before = memory.aw_count;
      request = manual_request(5, BKH_REQ_RD_OWN, 200, line, 4'b0001);
      request.agent = 4'd7;
      @(negedge clk) manual_req[5].push_back(request);
      once_answer(item, 200, '0, writes_before);
      once_check(item, count_before);
    end
    item = once_item("request of op 5 outside the window", 6, BKH_ERR_FLIT, outside_address, BKH_ERR_WINDOW,
                     outside_address, ANSWER_NONE);
    item.early_flit = 1;
    clear_errors(count_before);
    writes_before = memory.aw_count;
    request = manual_request(6, BKH_REQ_RD_SHARED, 22, outside, 4'b0001);
    request.op = bkh_req_op_e'(3'd5);
    @(negedge clk) manual_req[6].push_back(request);
    once_answer(item, 22, '0, writes_before);
    once_check(item, count_before);
    begin
      logic [BKH_LINE_W-1:0] line = window_line(36864 + 16 * round++);
      item = once_item("read-shared of mask 0000 with agent field 2", 7, BKH_ERR_FLIT, {line, 8'h00}, BKH_ERR_AGENT,
                       {line, 8'h00}, ANSWER_NONE);
      item.early_flit = 1;
      clear_errors(count_before);
      writes_before = memory.aw_count;
      request = manual_request(7, BKH_REQ_RD_SHARED, 23, line, 4'b0000);
      request.agent = 4'd2;
      @(negedge clk) manual_req[7].push_back(request);
      once_answer(item, 23, '0, writes_before);
      once_check(item, count_before);
    end
  endtask
