  // random traffic under held response and snoop channels

  // Three agents, picked by the seed, hold agt_rsp_ready, agt_snp_ready or both low for windows of
  // thousands of cycles. They share a few lines among themselves, and during a response hold one
  // of them also reads lines that free agents have just taken in M, so that bk_home owes it snoop
  // data. The six free agents run in two groups of three on lines that no holder ever touches.
  // Their requests and write-backs wait for no held agent, so they must complete within the
  // bound below, and every agent's readies must keep the Flow control rule.
  localparam int STRESS_HOLDERS = 3;
  localparam int STRESS_GROUP = 3;
  localparam int STRESS_GROUP_LINES = 32;
  localparam int STRESS_FREE_LINES = 2 * STRESS_GROUP_LINES;
  localparam longint STRESS_HOLDER_BASE = 512;
  localparam int STRESS_HOLDER_LINES = 32;
  localparam longint STRESS_SUPPLY_BASE = 1024;
  localparam int STRESS_SUPPLY_LINES = 56;
  localparam int STRESS_SUPPLY_ROUNDS = 50;
  localparam int STRESS_FREE_OPEN = 3;
  localparam int STRESS_HOLDER_OPEN = 4;

  // latencies of the bench that the bound assumes, checked as the test runs
  localparam int STRESS_SNOOP_LATENCY = 64;
  localparam int STRESS_MEMORY_LATENCY = 100;
  localparam int STRESS_ACK_LATENCY = 64;
  localparam int STRESS_SNOOP_ROUNDS = 2;
  localparam int STRESS_MEMORY_ROUNDS = 2;

  bit     stress_watch;
  bit     stress_free[AGENTS_MAX];
  bit     stress_holder[AGENTS_MAX];
  longint stress_bound;
  longint stress_open[AGENTS_MAX][MSHRS][4];
  bit     stress_late[AGENTS_MAX][MSHRS][4];
  longint stress_wb_open[AGENTS_MAX][WB_IDS];
  int     stress_line[AGENTS_MAX][MSHRS];
  int     stress_wb_line[AGENTS_MAX][WB_IDS];
  bit     stress_wb_late[AGENTS_MAX][WB_IDS];
  bit     stress_mid_message[AGENTS_MAX];
  longint stress_snoop_at[AGENTS_MAX][256];
  longint stress_grant_at[AGENTS_MAX][MSHRS][4];
  longint stress_read_at[1 << BKH_AXI_ID_W];

  int     stress_requests;
  int     stress_writebacks;
  int     stress_requests_held;
  int     stress_late_count;
  string  stress_late_first;
  longint stress_worst_request;
  longint stress_worst_writeback;
  longint stress_worst_snoop;
  longint stress_worst_ack;
  longint stress_worst_read;
  longint stress_rsp_waiting;
  longint stress_snp_waiting;
  int     stress_windows[3];
  int     stress_supplies;
  bit     stress_supplying;
  int     stress_holders_done;

  function automatic bit stress_free_line(input logic [BKH_LINE_W-1:0] line);
    return line[BKH_LINE_W-1:BKH_WLINE_W] == window_base && line[BKH_WLINE_W-1:0] < STRESS_FREE_LINES;
  endfunction

  function automatic bit stress_any_held();
    for (int a = 0; a < AGENTS; a++) if (stress_holder[a] && (knobs[a].rsp_stall != 0 || knobs[a].snp_stall != 0))
      return 1;
    return 0;
  endfunction

  function automatic void stress_late_seen(input string text);
    stress_late_count++;
    if (stress_late_first == "") stress_late_first = text;
    if (stress_late_count <= 10) $display("%s: %s", test_name, text);
  endfunction

  // handshakes of one free agent
  function automatic void stress_sample(input int a);
    bk_home_req_flit_t req = agt_req[a];
    bk_home_rsp_flit_t rsp = agt_rsp[a];
    bk_home_srsp_flit_t srsp = agt_srsp[a];
    bk_home_snp_t snoop = agt_snp[a];
    longint latency;

    // a write-back counts from its first flit on the channel
    if (agt_req_valid[a] && !stress_mid_message[a] && req.op == BKH_REQ_WRITEBACK && stress_free_line(req.line) &&
        stress_wb_open[a][req.txn] == 0) begin
      stress_wb_open[a][req.txn] = cycle;
      stress_wb_line[a][req.txn] = int'(req.line[BKH_WLINE_W-1:0]);
    end
    if (agt_req_valid[a] && agt_req_ready[a]) begin
      stress_mid_message[a] = !req.last;
      if (req.last && req.op != BKH_REQ_WRITEBACK && req.op != BKH_REQ_RELEASE && stress_free_line(req.line) &&
          int'(req.txn) < MSHRS) begin
        stress_line[a][req.txn] = int'(req.line[BKH_WLINE_W-1:0]);
        for (int s = 0; s < 4; s++)
          if (req.mask[s]) begin
            stress_open[a][req.txn][s] = cycle;
            stress_late[a][req.txn][s] = 0;
          end
      end
    end

    // grants and write-back acknowledges
    if (agt_rsp_valid[a] && agt_rsp_ready[a] && rsp.last) begin
      if (rsp.op == BKH_RSP_GRANT && int'(rsp.txn) < MSHRS) begin
        for (int s = 0; s < 4; s++) begin
          if (!rsp.granted[s]) continue;
          stress_grant_at[a][rsp.txn][s] = cycle;
          if (stress_open[a][rsp.txn][s] == 0) continue;
          latency = cycle - stress_open[a][rsp.txn][s];
          stress_requests++;
          if (stress_any_held()) stress_requests_held++;
          if (latency > stress_worst_request) stress_worst_request = latency;
          if (latency > stress_bound && !stress_late[a][rsp.txn][s])
            stress_late_seen($sformatf("agent %0d txn %0d line %0h sector %0d granted %0d cycles after its request, bound %0d",
                                       a, rsp.txn, stress_line[a][rsp.txn], s, latency, stress_bound));
          stress_open[a][rsp.txn][s] = 0;
        end
      end else if (rsp.op == BKH_RSP_WB_ACK && int'(rsp.txn) < WB_IDS && stress_wb_open[a][rsp.txn] != 0) begin
        latency = cycle - stress_wb_open[a][rsp.txn];
        stress_writebacks++;
        if (latency > stress_worst_writeback) stress_worst_writeback = latency;
        if (latency > stress_bound && !stress_wb_late[a][rsp.txn])
          stress_late_seen($sformatf("agent %0d write-back id %0d line %0h acknowledged %0d cycles after its first flit, bound %0d",
                                     a, rsp.txn, stress_wb_line[a][rsp.txn], latency, stress_bound));
        stress_wb_open[a][rsp.txn] = 0;
        stress_wb_late[a][rsp.txn] = 0;
      end
    end

    // the bench's own snoop and acknowledge latencies
    if (agt_snp_valid[a] && agt_snp_ready[a]) stress_snoop_at[a][snoop.id] = cycle;
    if (agt_srsp_valid[a] && agt_srsp_ready[a] && srsp.last) begin
      if (srsp.op == BKH_SRSP_SNOOP && stress_snoop_at[a][srsp.id] != 0) begin
        latency = cycle - stress_snoop_at[a][srsp.id];
        if (latency > stress_worst_snoop) stress_worst_snoop = latency;
        stress_snoop_at[a][srsp.id] = 0;
      end
      if (srsp.op == BKH_SRSP_COMPACK && int'(srsp.id) < MSHRS)
        for (int s = 0; s < 4; s++)
          if (srsp.mask[s] && stress_grant_at[a][srsp.id][s] != 0) begin
            latency = cycle - stress_grant_at[a][srsp.id][s];
            if (latency > stress_worst_ack) stress_worst_ack = latency;
            stress_grant_at[a][srsp.id][s] = 0;
          end
    end
  endfunction

  // requests and write-backs still open past the bound are reported while they wait
  function automatic void stress_scan();
    for (int a = 0; a < AGENTS; a++) begin
      if (!stress_free[a]) continue;
      for (int txn = 0; txn < MSHRS; txn++)
        for (int s = 0; s < 4; s++)
          if (stress_open[a][txn][s] != 0 && !stress_late[a][txn][s] && cycle - stress_open[a][txn][s] > stress_bound)
          begin
            stress_late[a][txn][s] = 1;
            stress_late_seen($sformatf("agent %0d txn %0d line %0h sector %0d not granted %0d cycles after its request at cycle %0d, bound %0d",
                                       a, txn, stress_line[a][txn], s, cycle - stress_open[a][txn][s],
                                       stress_open[a][txn][s], stress_bound));
          end
      for (int id = 0; id < WB_IDS; id++)
        if (stress_wb_open[a][id] != 0 && !stress_wb_late[a][id] && cycle - stress_wb_open[a][id] > stress_bound) begin
          stress_wb_late[a][id] = 1;
          stress_late_seen($sformatf("agent %0d write-back id %0d line %0h not acknowledged %0d cycles after its first flit at cycle %0d, bound %0d",
                                     a, id, stress_wb_line[a][id], cycle - stress_wb_open[a][id], stress_wb_open[a][id],
                                     stress_bound));
        end
    end
  endfunction

  always @(posedge clk)
    if (stress_watch && rst_n) begin
      for (int a = 0; a < AGENTS; a++) begin
        if (stress_free[a]) stress_sample(a);
        if (stress_holder[a] && agt_rsp_valid[a] && !agt_rsp_ready[a]) stress_rsp_waiting++;
        if (stress_holder[a] && agt_snp_valid[a] && !agt_snp_ready[a]) stress_snp_waiting++;
      end
      if (axi_ar_valid && axi_ar_ready) stress_read_at[axi_ar.id] = cycle;
      if (axi_r_valid && axi_r_ready && axi_r.last && stress_read_at[axi_r.id] != 0) begin
        if (cycle - stress_read_at[axi_r.id] > stress_worst_read) stress_worst_read = cycle - stress_read_at[axi_r.id];
        stress_read_at[axi_r.id] = 0;
      end
      if (cycle % 128 == 0) stress_scan();
    end

  // Completion bound of one free request. U = 64 + S * Ls + 2 * M * Lm + La with the bench's
  // latencies and two rounds of the snoop and AXI id pools, where the bench's load needs at most
  // one; the second round is the margin. K keeps only the sector wait list, A + 2 with A the
  // agents that share the line, because no line of the test leaves the filter (every line has a
  // filter set of its own) and the bench keeps at most 56 + 3 * 4 * 4 + 6 * 3 * 4 = 176
  // transaction entries and 30 write-back entries open by requests, below 192 and 32.
  function automatic longint stress_bound_for();
    longint unit = 64 + STRESS_SNOOP_ROUNDS * STRESS_SNOOP_LATENCY + 2 * STRESS_MEMORY_ROUNDS * STRESS_MEMORY_LATENCY +
        STRESS_ACK_LATENCY;
    longint waits = STRESS_GROUP + 2;
    return waits * unit + 1000;
  endfunction

  // free agents take whole lines in M, then the holder asks for them with its response channel held
  task automatic stress_supply(input int holder, input int round);
    int free_agents[$];
    bit drained;
    for (int a = 0; a < AGENTS; a++) if (stress_free[a]) free_agents.push_back(a);
    // spread out, so that the R channel stays inside the memory latency the bound assumes
    for (int n = 0; n < STRESS_SUPPLY_LINES; n++) begin
      order(free_agents[n % free_agents.size()], CMD_REQUEST,
            window_line(STRESS_SUPPLY_BASE + longint'(round) * STRESS_SUPPLY_LINES + n), 4'b1111, BKH_REQ_RD_OWN);
      repeat (8) @(posedge clk);
    end
    do begin
      @(posedge clk);
      drained = 1;
      foreach (free_agents[i]) if (commands[free_agents[i]].size() != 0) drained = 0;
    end while (!drained);
    repeat (400) @(posedge clk);
  endtask

  task automatic stress_hold(input int holder, input longint stop_at, input int hold_min, input int hold_max);
    while (cycle + hold_min + 2000 < stop_at) begin
      int mode;
      int length;
      bit supply = 0;
      repeat ($urandom_range(2000, 300)) @(posedge clk);
      mode = $urandom_range(99) < 35 ? 0 : $urandom_range(99) < 40 ? 1 : 2;
      length = $urandom_range(hold_max, hold_min);
      if (mode != 1 && !stress_supplying && stress_supplies < STRESS_SUPPLY_ROUNDS) begin
        supply = 1;
        stress_supplying = 1;
        stress_supply(holder, stress_supplies);
      end
      @(negedge clk);
      knobs[holder].rsp_stall = mode != 1 ? 100 : 0;
      knobs[holder].snp_stall = mode != 0 ? 100 : 0;
      stress_windows[mode]++;
      $display("%s: agent %0d holds %s for %0d cycles from cycle %0d%s", test_name, holder,
               mode == 0 ? "agt_rsp_ready" : mode == 1 ? "agt_snp_ready" : "agt_rsp_ready and agt_snp_ready", length,
               cycle, supply ? $sformatf(", asking for %0d lines held in M", STRESS_SUPPLY_LINES) : "");
      if (supply) begin
        for (int n = 0; n < STRESS_SUPPLY_LINES; n++) begin
          order(holder, CMD_REQUEST, window_line(STRESS_SUPPLY_BASE + longint'(stress_supplies) * STRESS_SUPPLY_LINES + n),
                4'b1111, $urandom_range(99) < 70 ? BKH_REQ_RD_OWN : BKH_REQ_RD_SHARED);
          repeat (8) @(posedge clk);
        end
        stress_supplies++;
      end
      repeat (supply ? length - 8 * STRESS_SUPPLY_LINES : length) @(posedge clk);
      @(negedge clk);
      knobs[holder].rsp_stall = 0;
      knobs[holder].snp_stall = 0;
      if (supply) begin
        repeat (1000) @(posedge clk);
        stress_supplying = 0;
      end
    end
    stress_holders_done++;
  endtask

  task automatic test_held_random(input int cycles);
    int hold_min;
    int hold_max;
    int order_of[AGENTS_MAX];
    int holders[$];
    int group = 0;
    int in_group = 0;
    longint stop_at;
    bit done;

    if (!$value$plusargs("hold_min=%d", hold_min)) hold_min = 6000;
    if (!$value$plusargs("hold_max=%d", hold_max)) hold_max = 9000;
    if (!$value$plusargs("flow_limit=%d", flow_limit)) flow_limit = 4 * AGENTS;
    stress_bound = stress_bound_for();
    expect_that(AGENTS >= STRESS_HOLDERS + 2 * STRESS_GROUP,
                $sformatf("%0d agents, the test needs %0d", AGENTS, STRESS_HOLDERS + 2 * STRESS_GROUP));
    if (AGENTS < STRESS_HOLDERS + 2 * STRESS_GROUP) return;

    // holders picked by the seed
    for (int a = 0; a < AGENTS; a++) order_of[a] = a;
    for (int a = AGENTS - 1; a > 0; a--) begin
      int pick = $urandom_range(a);
      int kept = order_of[a];
      order_of[a] = order_of[pick];
      order_of[pick] = kept;
    end
    for (int i = 0; i < AGENTS; i++) begin
      int a = order_of[i];
      if (i < STRESS_HOLDERS) begin
        stress_holder[a] = 1;
        holders.push_back(a);
        random_agent(a, STRESS_HOLDER_BASE, STRESS_HOLDER_LINES, 25);
        knobs[a].max_outstanding = STRESS_HOLDER_OPEN;
        knobs[a].weight_drop = 2;
        continue;
      end
      if (i >= STRESS_HOLDERS + 2 * STRESS_GROUP) continue;
      stress_free[a] = 1;
      random_agent(a, longint'(group) * STRESS_GROUP_LINES, STRESS_GROUP_LINES, 20);
      knobs[a].weight_rd_shared = 4;
      knobs[a].weight_rd_own = 3;
      knobs[a].weight_upgrade = 2;
      knobs[a].weight_writeback = 3;
      knobs[a].weight_drop = 2;
      knobs[a].max_outstanding = STRESS_FREE_OPEN;
      knobs[a].ack_delay = 10;
      knobs[a].snoop_delay = 10;
      in_group++;
      if (in_group == STRESS_GROUP) begin
        group++;
        in_group = 0;
      end
    end
    $display("%s: holders %0d %0d %0d, bound of a free request %0d cycles", test_name, holders[0], holders[1],
             holders[2], stress_bound);
    mem_knobs.read_min = 20;
    mem_knobs.read_max = 40;
    mem_knobs.write_min = 20;
    mem_knobs.write_max = 40;

    flow_watch = 1;
    stress_watch = 1;
    stop_at = cycle + cycles;
    foreach (holders[i]) begin
      automatic int holder = holders[i];
      fork
        stress_hold(holder, stop_at, hold_min, hold_max);
      join_none
    end
    while (cycle < stop_at || stress_holders_done < STRESS_HOLDERS) @(posedge clk);

    // every hold released, then everything must complete
    for (int a = 0; a < AGENTS; a++) knobs[a].enable = 0;
    wait_all_quiet(40000, done);
    expect_that(done, $sformatf("requests still open 40000 cycles after the holds ended, busy agents%s",
                                busy_agents()));
    stress_scan();
    stress_watch = 0;
    flow_report();

    $display("%s: %0d hold windows of agt_rsp_ready, %0d of agt_snp_ready, %0d of both, %0d with lines owed in M",
             test_name, stress_windows[0], stress_windows[1], stress_windows[2], stress_supplies);
    $display("%s: %0d free request sectors granted, %0d of them while a channel was held, %0d free write-backs", test_name,
             stress_requests, stress_requests_held, stress_writebacks);
    figure("held_random_bound", real'(stress_bound));
    figure("held_random_worst_request", real'(stress_worst_request));
    figure("held_random_worst_writeback", real'(stress_worst_writeback));
    figure("held_random_bench_snoop_latency", real'(stress_worst_snoop));
    figure("held_random_bench_ack_latency", real'(stress_worst_ack));
    figure("held_random_bench_read_latency", real'(stress_worst_read));
    expect_that(stress_late_count == 0,
                $sformatf("%0d free requests or write-backs past the bound of %0d cycles, first: %s", stress_late_count,
                          stress_bound, stress_late_first));
    expect_that(stress_worst_snoop <= STRESS_SNOOP_LATENCY && stress_worst_ack <= STRESS_ACK_LATENCY &&
                stress_worst_read <= STRESS_MEMORY_LATENCY,
                $sformatf("the bench's latencies (snoop %0d, acknowledge %0d, read %0d) exceed what the bound assumes (%0d, %0d, %0d)",
                          stress_worst_snoop, stress_worst_ack, stress_worst_read, STRESS_SNOOP_LATENCY,
                          STRESS_ACK_LATENCY, STRESS_MEMORY_LATENCY));
    expect_that(stress_windows[0] + stress_windows[2] > 0 && stress_windows[1] + stress_windows[2] > 0 &&
                stress_supplies > 0,
                $sformatf("hold windows: %0d of agt_rsp_ready, %0d of agt_snp_ready, %0d of both, %0d with lines owed",
                          stress_windows[0], stress_windows[1], stress_windows[2], stress_supplies));
    expect_that(stress_rsp_waiting > 0 && stress_snp_waiting > 0,
                $sformatf("a held channel had a message waiting for %0d cycles (responses) and %0d (snoops)",
                          stress_rsp_waiting, stress_snp_waiting));
    expect_that(stress_requests_held > 200 && stress_writebacks > 20,
                $sformatf("only %0d free request sectors granted during holds and %0d free write-backs", stress_requests_held,
                          stress_writebacks));
  endtask
