  // data-buffer room of agents that hold a channel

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

  task automatic held_wait(input string what, input int limit, inout bit ok, output int waited,
                           input int kind, input int agent, input int value);
    bit seen = 0;
    waited = 0;
    while (ok && !seen && waited <= limit) begin
      @(posedge clk);
      waited++;
      case (kind)
        HELD_SNOOP: seen = agt_snp_valid[agent] && agt_snp[agent].line == held_read_line;
        HELD_ANSWER: seen = agt_srsp_valid[agent] && agt_srsp_ready[agent] && agt_srsp[agent].op == BKH_SRSP_SNOOP &&
            agt_srsp[agent].last && int'(agt_srsp[agent].id) == value;
        HELD_GRANT: seen = agt_rsp_valid[agent] && agt_rsp[agent].op == BKH_RSP_GRANT;
        HELD_SECTORS: seen = sectors_granted[agent] >= value;
        HELD_WB_VALID: seen = agt_req_valid[agent] && agt_req[agent].op == BKH_REQ_WRITEBACK;
        HELD_WB_TAKEN: seen = agt_req_valid[agent] && agt_req_ready[agent] && agt_req[agent].op == BKH_REQ_WRITEBACK &&
            agt_req[agent].last;
        HELD_READ_TAKEN: seen = agt_req_valid[agent] && agt_req_ready[agent] && agt_req[agent].op == BKH_REQ_RD_SHARED &&
            agt_req[agent].line == held_read_line;
        default: seen = agt_rsp_valid[agent] && agt_rsp_ready[agent] && agt_rsp[agent].op == BKH_RSP_WB_ACK &&
            int'(agt_rsp[agent].txn) == value;
      endcase
    end
    if (ok && !seen) begin
      expect_that(0, $sformatf("%s: not within %0d cycles", what, limit));
      ok = 0;
    end
  endtask

  // agent reader reads line z, which owner holds dirty, and agent writer writes line y back, both
  // bounded as on an idle home
  task automatic held_probe_run(input string tag, input string when, input int reader, input int owner, input int writer,
                                input logic [BKH_LINE_W-1:0] z, input logic [BKH_LINE_W-1:0] y);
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
        held_wait($sformatf("%s: agent %0d's read-shared of %h taken", when, reader, z), 2 + margin, ok, waited, HELD_READ_TAKEN,
                  reader, 0);
        at = cycle;
        held_wait($sformatf("%s: snoop of agent %0d for agent %0d's read-shared of %h", when, owner, reader, z),
                  snoop_budget, ok, waited, HELD_SNOOP, owner, 0);
        if (ok) figure({test_name, "_", tag, "_request_to_snoop"}, real'(waited));
        id = int'(agt_snp[owner].id);
        held_wait($sformatf("%s: agent %0d's answer to snoop id %0d taken", when, owner, id), answer_budget, ok,
                  waited, HELD_ANSWER, owner, id);
        held_wait($sformatf("%s: first grant flit to agent %0d after the snoop data", when, reader), grant_budget,
                  ok, waited, HELD_GRANT, reader, 0);
        held_wait($sformatf("%s: grant of 1111 to agent %0d", when, reader), 8 + margin, ok, waited, HELD_SECTORS, reader,
                  granted_before + 4);
        if (ok) figure({test_name, "_", tag, "_read_latency"}, real'(cycle - at));
      end
      begin
        bit ok = 1;
        int waited;
        int txn;
        longint first;
        order(writer, CMD_WRITEBACK, y, 4'hf);
        held_wait($sformatf("%s: agent %0d's write-back of %h on its channel", when, writer, y), 20, ok, waited, HELD_WB_VALID,
                  writer, 0);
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

  // agents 1 to 8 own seven lines each dirty, the fourth also z and the third y, with the probe
  // lines of the idle run as well
  function automatic logic [BKH_LINE_W-1:0] held_data_line(input int index);
    return window_line(57344 + index);
  endfunction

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

  // Six agents hold agt_snp_ready low while the other three read-own or read the lines they hold
  // dirty, so that every snoop id of the holders waits with its room reserved. Then four agents
  // hold both channels, with memory data owed to them as well. Each time agent 2's read of z and
  // agent 3's write-back of y must go as on an idle home.
  task automatic test_snoop_room_held();
    int holders[$] = '{0, 1, 5, 6, 7, 8};
    int requesters[$] = '{2, 3, 4};
    bit ok;
    held_start(0, ok);
    if (!ok) finish_stuck();
    held_snoops_owed("snoops", "six agents holding agt_snp_ready with snoops owed", holders, requesters, 0, 128,
                     held_data_line(64), held_data_line(65));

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
    for (int n = 0; n < 40; n++) order(1 + n % 3, CMD_REQUEST, held_data_line(base + 64 + n), 4'hf,
                                       n % 2 ? BKH_REQ_RD_OWN : BKH_REQ_RD_SHARED);
    for (int n = 0; n < 44; n++) order(0, CMD_REQUEST, held_data_line(base + n), 4'hf, BKH_REQ_RD_OWN);
    repeat (1500) @(posedge clk);

    held_probe_run("mixed", when, 2, 4, 3, z, y);
    held_rsp_waits(0, granted_before);
    for (int h = 1; h < holders.size(); h++)
      expect_that(agt_snp_valid[holders[h]], $sformatf("%s: no snoop waited for agent %0d's agt_snp_ready during the probe",
                                                       when, holders[h]));
    held_release(holders);
  endtask

  task automatic held_snoops_owed(input string tag, input string when, input int holders[$], input int requesters[$], input int reads,
                                  input int base, input logic [BKH_LINE_W-1:0] z, input logic [BKH_LINE_W-1:0] y);
    int lines = 10 * holders.size();
    int granted[AGENTS_MAX];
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
    foreach (holders[h]) begin
      expect_that(agt_snp_valid[holders[h]], $sformatf("%s: no snoop waited for agent %0d's agt_snp_ready during the probe",
                                                       when, holders[h]));
      if (reads > 0)
        expect_that(agt_rsp_valid[holders[h]] && sectors_granted[holders[h]] == granted[holders[h]],
                    $sformatf("%s: agent %0d took grants or had none waiting during the probe", when, holders[h]));
    end
    held_release(holders);
    held_watch = 1;
  endtask

