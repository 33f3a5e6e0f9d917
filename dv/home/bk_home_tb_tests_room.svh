  // data-buffer room while snoops and grants wait for held agents

  // Every held agent holds agt_rsp_ready and agt_snp_ready low once the lines are set up. Then
  // the snooper read-owns the lines that the held agents share, each held agent reads lines from
  // memory and read-owns lines of the owner, and with swap set read-owns a dirty line of the
  // next held agent. With probe_shares set the probe read-shares a dirty line of the first held
  // agent. With evictions set the probe reads that many new lines of filter sets 1, 2 and on, whose
  // ways hold lines of the held agents from the rounds before, so that back-invalidations snoop
  // them. The probe's read of a line that nobody holds, and its write-back, wait for no
  // transaction of a held agent.
  typedef struct {
    string               name;
    bit [AGENTS_MAX-1:0] held;
    int                  probe;
    int                  snooper;
    int                  owner;
    int                  shared_lines;
    int                  reads;
    int                  owned;
    bit                  swap;
    bit                  probe_shares;
    bit                  reads_first;
    int                  evictions;
  } room_round_t;

  int room_next;

  typedef struct {
    int                    agent;
    logic [BKH_LINE_W-1:0] line;
  } room_request_t;

  // requests taken and sectors granted, by agent and line
  logic [BKH_LINE_W-1:0] room_txn_line[AGENTS_MAX][int];
  bit                    room_taken[AGENTS_MAX][logic [BKH_LINE_W-1:0]];
  logic [3:0]            room_granted[AGENTS_MAX][logic [BKH_LINE_W-1:0]];

  always @(posedge clk)
    if (rst_n)
      for (int a = 0; a < AGENTS; a++) begin
        if (agt_req_valid[a] && agt_req_ready[a] && agt_req[a].last && agt_req[a].op != BKH_REQ_WRITEBACK) begin
          room_txn_line[a][int'(agt_req[a].txn)] = agt_req[a].line;
          room_taken[a][agt_req[a].line] = 1;
        end
        if (agt_rsp_valid[a] && agt_rsp_ready[a] && agt_rsp[a].op == BKH_RSP_GRANT && agt_rsp[a].last &&
            room_txn_line[a].exists(int'(agt_rsp[a].txn))) begin
          automatic logic [BKH_LINE_W-1:0] line = room_txn_line[a][int'(agt_rsp[a].txn)];
          room_granted[a][line] = (room_granted[a].exists(line) ? room_granted[a][line] : 4'h0) | agt_rsp[a].granted;
        end
      end

  function automatic logic [BKH_LINE_W-1:0] room_line();
    return window_line(40960 + room_next++);
  endfunction

  // the completion bound of the specification counted over some agents, each with up to open
  // requests; the flit wait W stays 4 x agents of the configuration
  function automatic longint room_bound(input int counted, input int open);
    longint requests = longint'(counted) * open;
    longint snoop_rounds = (4 * longint'(CFG.txns + CFG.evicts) + CFG.snoops - 1) / CFG.snoops;
    longint read_rounds = (4 * longint'(CFG.txns) + CFG.axi_reads - 1) / CFG.axi_reads;
    longint write_rounds = (4 * longint'(CFG.txns + CFG.evicts + CFG.wbs) + CFG.axi_writes - 1) / CFG.axi_writes;
    longint memory_rounds = read_rounds > write_rounds ? read_rounds : write_rounds;
    longint flit_wait = 4 * longint'(AGENTS);
    longint unit = 64 + snoop_rounds * (64 + 16 * flit_wait) + 2 * memory_rounds * 160 + 32 + flit_wait;
    longint waits = (4 * requests + CFG.txns - 1) / CFG.txns + (requests + CFG.evicts - 1) / CFG.evicts +
        (4 * requests + CFG.sf_ways - 1) / CFG.sf_ways + counted + 2;
    return waits * unit + 1000;
  endfunction

  function automatic string room_agents(input bit [AGENTS_MAX-1:0] set);
    string text = "";
    for (int a = 0; a < AGENTS; a++) if (set[a]) text = {text, text == "" ? "" : ",", $sformatf("%0d", a)};
    return text;
  endfunction

  function automatic int room_next_held(input bit [AGENTS_MAX-1:0] held, input int agent);
    for (int step = 1; step <= AGENTS; step++) if (held[(agent + step) % AGENTS]) return (agent + step) % AGENTS;
    return agent;
  endfunction

  // the probe's read-shared of z, from the handshake to the grant of all four sectors
  task automatic room_read(input string when, input int probe, input logic [BKH_LINE_W-1:0] z, input int txn,
                           input longint bound, input string counted);
    longint taken_at = -1;
    longint ar_at = -1;
    longint done_at = -1;
    logic [3:0] granted = '0;
    bit error_grant = 0;
    int waited = 0;
    order_txn(probe, z, 4'hf, BKH_REQ_RD_SHARED, txn);
    while (taken_at < 0 && waited < 4 * AGENTS + 20) begin
      @(posedge clk);
      waited++;
      if (agt_req_valid[probe] && agt_req_ready[probe] && agt_req[probe].op == BKH_REQ_RD_SHARED &&
          agt_req[probe].line == z && agt_req[probe].last)
        taken_at = cycle;
    end
    expect_that(taken_at >= 0, $sformatf("%s: agent %0d's read-shared of %h not taken within %0d cycles (home interface, Flow control)",
                                         when, probe, z, 4 * AGENTS + 20));
    if (taken_at < 0) return;
    while (granted != 4'hf && cycle - taken_at < bound) begin
      @(posedge clk);
      if (axi_ar_valid && axi_ar_ready && axi_ar.addr[BKH_ADDR_W-1:8] == z && ar_at < 0) ar_at = cycle;
      if (agt_rsp_valid[probe] && agt_rsp_ready[probe] && agt_rsp[probe].op == BKH_RSP_GRANT &&
          agt_rsp[probe].last && int'(agt_rsp[probe].txn) == txn) begin
        granted |= agt_rsp[probe].granted;
        if (agt_rsp[probe].status != BKH_OK) error_grant = 1;
        if (granted == 4'hf) done_at = cycle;
      end
    end
    expect_that(ar_at >= 0 && done_at >= 0 && !error_grant,
                $sformatf("%s: agent %0d's read-shared of %h (txn %0d), which waits for no transaction of a held agent, %s and granted %b%s of 1111 within %0d cycles of its handshake, the completion bound counted with the held agents left out (%s) (home interface, Flow control and Completion bound)",
                          when, probe, z, txn, ar_at >= 0 ? "read from memory" : "not read from memory", granted,
                          error_grant ? " with an error grant" : "", bound, counted));
    if (ar_at >= 0) figure({test_name, "_", when, "_request_to_ar"}, real'(ar_at - taken_at));
    if (done_at >= 0) figure({test_name, "_", when, "_request_to_grant"}, real'(done_at - taken_at));
  endtask

  // the probe's write-back of w, from its first flit to its acknowledge
  task automatic room_writeback(input string when, input int probe, input logic [BKH_LINE_W-1:0] w, input longint bound,
                                input string counted);
    longint first_at = -1;
    longint taken_at = -1;
    longint ack_at = -1;
    int txn = -1;
    int waited = 0;
    knobs[probe].victim_delay = 0;
    order(probe, CMD_WRITEBACK, w, 4'hf);
    while (first_at < 0 && waited < 100) begin
      @(posedge clk);
      waited++;
      if (agt_req_valid[probe] && agt_req[probe].op == BKH_REQ_WRITEBACK && agt_req[probe].line == w) begin
        first_at = cycle;
        txn = int'(agt_req[probe].txn);
      end
    end
    expect_that(first_at >= 0, $sformatf("%s: the bench put no write-back of %h on agent %0d's channel", when, w,
                                         probe));
    if (first_at < 0) return;
    while (ack_at < 0 && cycle - first_at < bound) begin
      if (agt_req_valid[probe] && agt_req_ready[probe] && agt_req[probe].op == BKH_REQ_WRITEBACK &&
          agt_req[probe].last && taken_at < 0)
        taken_at = cycle;
      if (agt_rsp_valid[probe] && agt_rsp_ready[probe] && agt_rsp[probe].op == BKH_RSP_WB_ACK &&
          int'(agt_rsp[probe].txn) == txn)
        ack_at = cycle;
      if (ack_at < 0) @(posedge clk);
    end
    expect_that(ack_at >= 0, $sformatf("%s: agent %0d's write-back of %h (txn %0d), which waits for no transaction of a held agent, %s and not acknowledged within %0d cycles of its first flit, the completion bound counted with the held agents left out (%s) (home interface, Flow control and Completion bound)",
                                       when, probe, w, txn, taken_at >= 0 ? "taken" : "not taken whole", bound,
                                       counted));
    if (taken_at >= 0) figure({test_name, "_", when, "_writeback_flits"}, real'(taken_at - first_at + 1));
    if (ack_at >= 0) figure({test_name, "_", when, "_writeback_to_ack"}, real'(ack_at - first_at));
  endtask

  function automatic int room_max(input int a, input int b);
    return a > b ? a : b;
  endfunction

  task automatic room_round(input room_round_t r);
    logic [BKH_LINE_W-1:0] shared[$];
    logic [BKH_LINE_W-1:0] reads[AGENTS_MAX][$];
    logic [BKH_LINE_W-1:0] owned[AGENTS_MAX][$];
    logic [BKH_LINE_W-1:0] dirty[AGENTS_MAX];
    logic [BKH_LINE_W-1:0] probe_dirty;
    logic [BKH_LINE_W-1:0] victims[$];
    room_request_t waits_held[$];
    logic [BKH_LINE_W-1:0] z;
    logic [BKH_LINE_W-1:0] w;
    int granted_before[AGENTS_MAX];
    int first_held = room_next_held(r.held, AGENTS - 1);
    int held_count = $countones(r.held);
    int open[AGENTS_MAX];
    int open_counted = 1;
    int open_all = 1;
    int index = 0;
    bit waiting;
    longint bound;
    longint bound_all;
    string counted;
    bit ok;

    // consecutive lines, so that no filter set takes more lines than it has ways
    for (int k = 0; k < r.shared_lines; k++) shared.push_back(room_line());
    for (int a = 0; a < AGENTS; a++) begin
      if (!r.held[a]) continue;
      for (int j = 0; j < r.owned; j++) owned[a].push_back(room_line());
      for (int j = 0; j < r.reads; j++) reads[a].push_back(room_line());
      if (r.swap) dirty[a] = room_line();
    end
    if (r.probe_shares) probe_dirty = room_line();
    for (int k = 0; k < r.evictions; k++) victims.push_back(window_line(40960 + 2 * CFG.sf_sets + 1 + k));
    z = room_line();
    w = room_line();

    // set-up on an idle home
    for (int a = 0; a < AGENTS; a++) begin
      if (!r.held[a] || r.shared_lines == 0) continue;
      for (int k = 0; k < r.shared_lines; k++) order_txn(a, shared[k], 4'hf, BKH_REQ_RD_SHARED, 5 + k);
      wait_all_quiet(20000, ok);
      expect_that(ok, $sformatf("%s: agent %0d's read-shareds not done on an idle home, busy agents%s", r.name, a,
                                busy_agents()));
      if (!ok) finish_stuck();
    end
    for (int a = 0; a < AGENTS; a++) begin
      if (!r.held[a]) continue;
      for (int j = 0; j < r.owned; j++) order_txn(r.owner, owned[a][j], 4'hf, BKH_REQ_RD_OWN, 1 + index++);
      if (r.swap) order_txn(a, dirty[a], 4'hf, BKH_REQ_RD_OWN, 60);
    end
    if (r.probe_shares) order_txn(first_held, probe_dirty, 4'hf, BKH_REQ_RD_OWN, 61);
    order_txn(r.probe, w, 4'hf, BKH_REQ_RD_OWN, 3);
    wait_all_quiet(20000, ok);
    expect_that(ok, $sformatf("%s: set-up not done on an idle home, busy agents%s", r.name, busy_agents()));
    if (!ok) finish_stuck();

    // requests open per agent while the probe runs
    for (int a = 0; a < AGENTS; a++) open[a] = 0;
    open[r.snooper] += r.shared_lines;
    open[r.probe] += 1 + int'(r.probe_shares) + r.evictions;
    for (int a = 0; a < AGENTS; a++)
      if (r.held[a]) open[a] += r.reads + r.owned + int'(r.swap);
    for (int a = 0; a < AGENTS; a++) begin
      open_all = room_max(open_all, open[a]);
      if (!r.held[a]) open_counted = room_max(open_counted, open[a]);
    end
    bound = room_bound(AGENTS - held_count, open_counted);
    bound_all = room_bound(AGENTS, open_all);
    counted = $sformatf("agents %0d counted of %0d, held agents %s, %0d requests open per agent, T_c %0d cycles",
                        AGENTS - held_count, AGENTS, room_agents(r.held), open_counted, bound);

    @(negedge clk);
    for (int a = 0; a < AGENTS; a++) begin
      granted_before[a] = sectors_granted[a];
      if (!r.held[a]) continue;
      knobs[a].rsp_stall = 100;
      knobs[a].snp_stall = 100;
    end
    repeat (4) @(posedge clk);

    for (int phase = 0; phase < 3; phase++) begin
      // snoops of the held agents, reads of the held agents, snoop data owed to them
      int step = r.reads_first ? (phase + 1) % 3 : phase;
      case (step)
        0: begin
          for (int k = 0; k < r.shared_lines; k++) begin
            order_txn(r.snooper, shared[k], 4'hf, BKH_REQ_RD_OWN, 10 + k);
            waits_held.push_back('{r.snooper, shared[k]});
          end
          for (int a = 0; a < AGENTS; a++)
            if (r.held[a] && r.swap) begin
              order_txn(a, dirty[room_next_held(r.held, a)], 4'hf, BKH_REQ_RD_OWN, 50);
              waits_held.push_back('{a, dirty[room_next_held(r.held, a)]});
            end
          if (r.probe_shares) begin
            order_txn(r.probe, probe_dirty, 4'hf, BKH_REQ_RD_SHARED, 51);
            waits_held.push_back('{r.probe, probe_dirty});
          end
          for (int k = 0; k < r.evictions; k++) order_txn(r.probe, victims[k], 4'hf, BKH_REQ_RD_SHARED, 40 + k);
        end
        1: begin
          for (int a = 0; a < AGENTS; a++)
            if (r.held[a])
              for (int j = 0; j < r.reads; j++) begin
                order_txn(a, reads[a][j], 4'hf, BKH_REQ_RD_SHARED, 20 + 2 * j);
                waits_held.push_back('{a, reads[a][j]});
              end
        end
        default: begin
          for (int a = 0; a < AGENTS; a++)
            if (r.held[a])
              for (int j = 0; j < r.owned; j++) begin
                order_txn(a, owned[a][j], 4'hf, BKH_REQ_RD_OWN, 21 + 2 * j);
                waits_held.push_back('{a, owned[a][j]});
              end
        end
      endcase
      repeat (phase == 0 ? 100 : phase == 1 ? 300 : 500) @(posedge clk);
    end

    // every request of the round was taken, and none that needs a held agent was granted
    foreach (waits_held[i]) begin
      int a = waits_held[i].agent;
      logic [BKH_LINE_W-1:0] line = waits_held[i].line;
      expect_that(room_taken[a].exists(line), $sformatf("%s: agent %0d's request for %h not taken (home interface, Flow control)",
                                                        r.name, a, line));
      expect_that(!room_granted[a].exists(line), $sformatf("%s: agent %0d's request for %h, which needs a held agent, granted %b while the agents hold",
                                                           r.name, a, line, room_granted[a].exists(line) ? room_granted[a][line] : 4'h0));
    end
    foreach (victims[k])
      expect_that(room_taken[r.probe].exists(victims[k]), $sformatf("%s: agent %0d's read-shared of %h not taken (home interface, Flow control)",
                                                                   r.name, r.probe, victims[k]));
    waiting = 0;
    for (int a = 0; a < AGENTS; a++) if (r.held[a] && agt_snp_valid[a]) waiting = 1;
    figure({test_name, "_", r.name, "_snoop_offered_to_held"}, real'(waiting));

    room_read(r.name, r.probe, z, 30, bound, counted);
    @(negedge clk);
    expect_that(sectors_granted[r.probe] - granted_before[r.probe] >= 4 * (1 + r.evictions),
                $sformatf("%s: agent %0d got %0d granted sectors, not the %0d of its reads of lines that nobody holds, by the end of its read of %h, the completion bound counted with the held agents left out (%s) (home interface, Flow control and Completion bound)",
                          r.name, r.probe, sectors_granted[r.probe] - granted_before[r.probe], 4 * (1 + r.evictions),
                          z, counted));
    room_writeback(r.name, r.probe, w, bound, counted);

    for (int a = 0; a < AGENTS; a++)
      if (r.held[a])
        expect_that(sectors_granted[a] == granted_before[a], $sformatf("%s: held agent %0d took %0d granted sectors",
                                                                       r.name, a, sectors_granted[a] - granted_before[a]));

    // the held agents raise their readies and everything completes
    @(negedge clk);
    for (int a = 0; a < AGENTS; a++) begin
      knobs[a].rsp_stall = 0;
      knobs[a].snp_stall = 0;
    end
    bkh_ref_release(cycle);
    wait_all_quiet(int'(bound_all), ok);
    expect_that(ok, $sformatf("%s: work open %0d cycles after the held agents raised their readies, the completion bound with every agent counted and %0d requests open per agent, busy agents%s",
                              r.name, bound_all, open_all, busy_agents()));
    if (!ok) finish_stuck();
    for (int a = 0; a < AGENTS; a++)
      if (r.held[a])
        expect_that(sectors_granted[a] - granted_before[a] == 4 * (r.reads + r.owned + int'(r.swap)),
                    $sformatf("%s: held agent %0d got %0d granted sectors after the release, expected %0d", r.name, a,
                              sectors_granted[a] - granted_before[a], 4 * (r.reads + r.owned + int'(r.swap))));
  endtask

  function automatic room_round_t room_plain(input string name, input bit [AGENTS_MAX-1:0] held, input int probe,
                                             input int snooper, input int owner);
    room_round_t r;
    r.name = name;
    r.held = held;
    r.probe = probe;
    r.snooper = snooper;
    r.owner = owner;
    r.shared_lines = 0;
    r.reads = 0;
    r.owned = 0;
    r.swap = 0;
    r.probe_shares = 0;
    r.reads_first = 0;
    r.evictions = 0;
    return r;
  endfunction

  task automatic test_held_snp_room();
    room_round_t r;
    bit [AGENTS_MAX-1:0] held = '0;
    mem_knobs.read_min = 10;
    mem_knobs.read_max = 40;
    mem_knobs.write_min = 10;
    mem_knobs.write_max = 40;
    for (int a = 0; a < AGENTS; a++) knobs[a].snoop_delay = 20;
    room_next = 0;
    held_watch = 1;

    if (AGENTS == 3) begin
      // agents 0 and 1 share A, which agent 2 read-owns, read C0 and C1 and read-own E0 and E1
      // from agent 2; agent 2 then reads Z
      r = room_plain("sharers", 3'b011, 2, 2, 2);
      r.shared_lines = 1;
      r.reads = 1;
      r.owned = 1;
      room_round(r);

      // snoop data of a held agent: after their reads each held agent read-owns the other's dirty
      // line, and agent 2 read-shares a dirty line of agent 0
      r = room_plain("dirty", 3'b011, 2, 2, 2);
      r.reads = 1;
      r.swap = 1;
      r.probe_shares = 1;
      r.reads_first = 1;
      room_round(r);

      // reads whose grants wait for held agt_rsp_ready, three lines per held agent
      r = room_plain("reads", 3'b011, 2, 2, 2);
      r.reads = 3;
      room_round(r);

      // back-invalidations of lines that the held agents hold, two of them on agent 0
      r = room_plain("evictions", 3'b011, 2, 2, 2);
      r.reads = 1;
      r.evictions = 3;
      room_round(r);
    end else begin
      // every agent but the probe 2 and the snooper 8 holds
      for (int a = 0; a < AGENTS; a++) held[a] = a != 2 && a != AGENTS - 1;
      r = room_plain("sharers", held, 2, AGENTS - 1, AGENTS - 1);
      r.shared_lines = 4;
      r.reads = 8;
      r.owned = 2;
      r.swap = 1;
      room_round(r);

      r.name = "reads_first";
      r.reads_first = 1;
      room_round(r);
    end

    $display("%s: longest low ready under a checked flit %0d cycles%s", test_name, held_worst,
             held_worst > 0 ? {", ", held_worst_what} : "");
    held_watch = 0;
  endtask
