  string  test_name;
  longint completion_bound;
  longint max_cycles;
  int     test_checks;
  int     test_failures;
  int     expected_errors;
  bit     check_counters;

  // completion bound of the specification with the bench's own requests open per agent
  function automatic longint bound_for(input longint open_per_agent);
    longint requests = longint'(AGENTS) * open_per_agent;
    longint snoop_rounds = (4 * longint'(CFG.txns + CFG.evicts) + CFG.snoops - 1) / CFG.snoops;
    longint read_rounds = (4 * longint'(CFG.txns) + CFG.axi_reads - 1) / CFG.axi_reads;
    longint write_rounds = (4 * longint'(CFG.txns + CFG.evicts + CFG.wbs) + CFG.axi_writes - 1) / CFG.axi_writes;
    longint memory_rounds = read_rounds > write_rounds ? read_rounds : write_rounds;
    longint flit_wait = 4 * longint'(AGENTS);
    longint unit = 64 + snoop_rounds * (64 + 16 * flit_wait) + 2 * memory_rounds * 160 + 32 + flit_wait;
    longint waits = (4 * requests + CFG.txns - 1) / CFG.txns + (requests + CFG.evicts - 1) / CFG.evicts +
        (4 * requests + CFG.sf_ways - 1) / CFG.sf_ways + AGENTS + 2;
    return waits * unit + 1000;
  endfunction

  task automatic read_counter(input int index, output longint value);
    logic [31:0] low;
    logic [31:0] high;
    apb.read(BKH_REG_COUNTER_BASE + 12'(4 * index), low);
    apb.read(BKH_REG_CNT_HI, high);
    value = {high, low};
  endtask

  // the home's counters against what the bench saw
  task automatic compare_counters();
    longint value;
    longint expected[BKH_COUNTERS];
    expected[0] = taken_by_op[BKH_REQ_RD_SHARED];
    expected[1] = taken_by_op[BKH_REQ_RD_OWN];
    expected[2] = taken_by_op[BKH_REQ_UPGRADE];
    expected[3] = taken_by_op[BKH_REQ_WRITEBACK];
    expected[4] = 0;
    expected[5] = -1;
    expected[6] = memory.ar_count;
    expected[7] = memory.aw_count;
    expected[8] = 0;
    for (int a = 0; a < AGENTS; a++) begin
      expected[4] += got_snoops[a];
      expected[8] += got_error_grants[a];
    end
    for (int i = 0; i < BKH_COUNTERS; i++) begin
      read_counter(i, value);
      if (expected[i] >= 0)
        expect_that(value == expected[i], $sformatf("counter %0d reads %0d, the bench saw %0d", i, value,
                                                    expected[i]));
    end
  endtask

  function automatic void expect_that(input bit ok, input string text);
    test_checks++;
    if (!ok) begin
      test_failures++;
      $error("%s: %s", test_name, text);
    end
  endfunction

  function automatic void figure(input string name, input real value);
    $display("FIGURE %s %0.3f", name, value);
  endfunction

  // watchdog in cycles
  always @(negedge clk)
    if (max_cycles > 0 && cycle > max_cycles) $fatal(1, "%s: no end after %0d cycles", test_name, max_cycles);

  // setup
  function automatic void idle_agents();
    for (int a = 0; a < AGENTS_MAX; a++) knobs[a] = quiet_agent();
    mem_knobs = plain_memory();
  endfunction

  task automatic set_window();
    logic [BKH_ADDR_W-1:0] base = {window_base, 28'h0};
    window_state = 1;
    apb.write(BKH_REG_WINDOW_HI, 32'(base[47:32]));
    apb.write(BKH_REG_WINDOW_LO, {base[31:28], 27'h0, 1'b1});
    repeat (2) @(posedge clk);
    window_state = 2;
  endtask

  task automatic wait_init();
    logic [31:0] status;
    int polls = 0;
    do begin
      apb.read(BKH_REG_STATUS, status);
      polls++;
    end while (!status[0] && polls < 20000);
    expect_that(status[0], "initialization never done");
  endtask

  task automatic start_bench();
    window_state = 0;
    rst_n = 1'b0;
    repeat (8) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;
    wait_init();
    set_window();
  endtask

  // completion bound applies from here
  task automatic release_backpressure();
    for (int a = 0; a < AGENTS; a++) begin
      knobs[a].rsp_stall = 0;
      knobs[a].snp_stall = 0;
      if (knobs[a].ack_delay > 20) knobs[a].ack_delay = 20;
      if (knobs[a].snoop_delay > 20) knobs[a].snoop_delay = 20;
    end
    mem_knobs.ar_stall = 0;
    mem_knobs.aw_stall = 0;
    mem_knobs.w_stall = 0;
    mem_knobs.r_stall = 0;
    mem_knobs.b_stall = 0;
    bkh_ref_release(cycle);
  endtask

  function automatic bit agents_quiet();
    for (int a = 0; a < AGENTS; a++) if (open_work[a] != 0 || commands[a].size() != 0) return 0;
    return 1;
  endfunction

  function automatic bit memory_quiet();
    return memory.reads.size() == 0 && memory.writes.size() == 0 && memory.aw_q.size() == 0 &&
        memory.w_q.size() == 0 && memory.b_q.size() == 0 && !axi_ar_valid && !axi_aw_valid && !axi_w_valid;
  endfunction

  task automatic wait_quiet(input int limit = 100000);
    int waited = 0;
    repeat (2) @(posedge clk);
    while (!(agents_quiet() && memory_quiet()) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    expect_that(agents_quiet() && memory_quiet(), $sformatf("work still open after %0d cycles", limit));
  endtask

  task automatic wait_agent(input int agent, input int limit = 20000);
    int waited = 0;
    repeat (2) @(posedge clk);
    while ((open_work[agent] != 0 || commands[agent].size() != 0) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    expect_that(open_work[agent] == 0, $sformatf("agent %0d still busy after %0d cycles", agent, limit));
  endtask

  task automatic read_errors(output logic [31:0] status, output logic [31:0] count);
    apb.read(BKH_REG_ERR_STATUS, status);
    apb.read(BKH_REG_ERR_COUNT, count);
  endtask

  task automatic finish_test();
    logic [31:0] status;
    logic [31:0] count;
    longint checks;
    longint errors;
    for (int a = 0; a < AGENTS; a++) knobs[a].enable = 0;
    release_backpressure();
    wait_quiet();
    expect_that(bkh_ref_final() == 0, "reference model end checks");
    if (check_counters) compare_counters();
    read_errors(status, count);
    if (expected_errors >= 0)
      expect_that(count == 32'(expected_errors), $sformatf("ERR_COUNT %0d (status %h), expected %0d", count,
                                                           status, expected_errors));
    checks = bkh_ref_stat("checks") + longint'(test_checks);
    errors = bkh_ref_stat("errors") + longint'(agent_errors) + longint'(test_failures);
    $display("%s: %0d requests, %0d grants (%0d with error), %0d snoops, %0d write-backs, %0d checks, %0d errors",
             test_name, bkh_ref_stat("requests"), bkh_ref_stat("grants"), bkh_ref_stat("error_grants"),
             bkh_ref_stat("snoops"), bkh_ref_stat("writebacks"), checks, errors);
    if (bkh_ref_stat("checks") == 0 || test_checks == 0) $error("%s: nothing was checked", test_name);
    else if (errors != 0) $error("%s: %0d errors", test_name, errors);
    else $display("PASS");
    $finish;
  endtask

  function automatic void random_agent(input int agent, input longint base, input int count, input int rate);
    knobs[agent] = quiet_agent();
    knobs[agent].enable = 1;
    knobs[agent].rate = rate;
    knobs[agent].line_base = base;
    knobs[agent].line_count = count;
  endfunction

  function automatic void stall_everything(input int percent);
    for (int a = 0; a < AGENTS; a++) begin
      knobs[a].rsp_stall = percent;
      knobs[a].snp_stall = percent;
      knobs[a].req_gap = percent;
    end
    mem_knobs.ar_stall = percent;
    mem_knobs.aw_stall = percent;
    mem_knobs.w_stall = percent;
    mem_knobs.r_stall = percent;
    mem_knobs.b_stall = percent;
  endfunction

  task automatic wait_request(input int agent, input bkh_req_op_e op, output longint at);
    do @(posedge clk); while (!(agt_req_valid[agent] && agt_req_ready[agent] && agt_req[agent].op == op &&
                                agt_req[agent].last));
    at = cycle;
  endtask

  // one agent, a few reads and writes
  task automatic test_smoke();
    logic [BKH_LINE_W-1:0] line;
    for (int i = 0; i < 4; i++) begin
      line = window_line(16 * i + 3);
      order(0, CMD_REQUEST, line, 4'b0001, BKH_REQ_RD_SHARED);
      order(0, CMD_REQUEST, line, 4'b0110, BKH_REQ_RD_OWN);
      wait_agent(0);
      order(0, CMD_WRITEBACK, line, 4'b0110);
      wait_agent(0);
      order(0, CMD_REQUEST, line, 4'b1110, BKH_REQ_RD_SHARED);
      wait_agent(0);
      order(0, CMD_DROP, line, 4'b1111);
      order(0, CMD_REQUEST, line, 4'b0011, BKH_REQ_RD_OWN);
      wait_agent(0);
    end
    expect_that(got_grants[0] >= 16, $sformatf("agent 0 saw %0d grants", got_grants[0]));
    expect_that(got_wb_acks[0] == 4, $sformatf("agent 0 saw %0d write-back acknowledges", got_wb_acks[0]));
  endtask

  // random traffic of every agent over shared lines, with backpressure for the first half
  task automatic test_random(input int lines, input int cycles, input int stall);
    longint requests;
    longint snoops;
    for (int a = 0; a < AGENTS; a++) begin
      random_agent(a, 0, lines, 30);
      knobs[a].weight_drop = 2;
    end
    stall_everything(stall);
    mem_knobs.read_err = 0;
    repeat (cycles / 2) @(posedge clk);
    release_backpressure();
    repeat (cycles / 2) @(posedge clk);
    requests = bkh_ref_stat("requests");
    snoops = bkh_ref_stat("snoops");
    expect_that(requests > 100, $sformatf("only %0d requests", requests));
    expect_that(snoops > 0, "no snoop in a sharing test");
    figure({test_name, "_snoops_per_request"}, real'(snoops) / real'(requests));
    figure({test_name, "_worst_latency"}, real'(bkh_ref_stat("worst_latency")));
    figure({test_name, "_bound"}, real'(completion_bound));
  endtask

  // H1: a write-back, then another agent reads the sector while memory lets reads pass the write
  task automatic test_h1();
    longint at;
    logic [BKH_LINE_W-1:0] line;
    mem_knobs.read_min = 4;
    mem_knobs.read_max = 12;
    mem_knobs.write_min = 200;
    mem_knobs.write_max = 300;
    knobs[0].victim_delay = 0;
    for (int i = 0; i < 12; i++) begin
      line = window_line(64 + 5 * i);
      order(0, CMD_REQUEST, line, 4'b0101, BKH_REQ_RD_OWN);
      wait_agent(0);
      order(0, CMD_WRITEBACK, line, 4'b0101);
      wait_request(0, BKH_REQ_WRITEBACK, at);
      order(1, CMD_REQUEST, line, i % 2 ? 4'b0001 : 4'b0101, BKH_REQ_RD_SHARED);
      wait_quiet();
    end
    expect_that(got_grants[1] >= 12, $sformatf("agent 1 saw %0d grants", got_grants[1]));

    // the same before a flip: agent 1 takes the page in device bias while the write-backs are open
    knobs[1].flip_hold = 100;
    for (int page = 0; page < 4; page++) begin
      for (int i = 0; i < 4; i++) order(0, CMD_REQUEST, window_line(256 + 16 * page + 3 * i), 4'b1111,
                                        BKH_REQ_RD_OWN);
      wait_agent(0);
      for (int i = 0; i < 4; i++) order(0, CMD_WRITEBACK, window_line(256 + 16 * page + 3 * i), 4'b1111);
      wait_request(0, BKH_REQ_WRITEBACK, at);
      order(1, CMD_FLIP, window_line(256 + 16 * page));
      wait_quiet();
    end
    expect_that(flips_done[1] == 4, $sformatf("agent 1 finished %0d flips of 4", flips_done[1]));
  endtask

  // H2: two requests for different sectors of one line, from two agents, both snoop a third
  task automatic test_h2();
    for (int i = 0; i < 16; i++) order(0, CMD_REQUEST, window_line(512 + 7 * i), 4'b1111, BKH_REQ_RD_OWN);
    wait_agent(0);
    knobs[0].snoop_delay = 60;
    for (int i = 0; i < 16; i++) begin
      order(1, CMD_REQUEST, window_line(512 + 7 * i), 4'b0001, BKH_REQ_RD_SHARED);
      order(2, CMD_REQUEST, window_line(512 + 7 * i), 4'b0010, BKH_REQ_RD_OWN);
    end
    wait_quiet();
    expect_that(got_snoops[0] >= 16, $sformatf("agent 0 saw %0d snoops", got_snoops[0]));
    expect_that(max_snoops_open[0] >= 2, $sformatf("agent 0 never had two snoops open (%0d)",
                                                   max_snoops_open[0]));
    expect_that(max_snoops_open[0] <= CFG.snoops, $sformatf("agent 0 had %0d snoops open",
                                                            max_snoops_open[0]));
    figure("h2_max_snoops_open", real'(max_snoops_open[0]));
  endtask

  // H3 and the read rate: single-sector reads sweeping more lines than the filter holds
  task automatic test_read_rate(input int lines_per_agent, input int warmup, input int window,
                                input int readers, input real target);
    longint grants_before;
    longint evictions_before;
    longint reads;
    longint evictions;
    mem_knobs.read_min = 120;
    mem_knobs.read_max = 120;
    for (int a = 0; a < readers; a++) begin
      random_agent(a, longint'(a) * lines_per_agent, lines_per_agent, 100);
      knobs[a].weight_rd_own = 0;
      knobs[a].weight_upgrade = 0;
      knobs[a].weight_writeback = 0;
      knobs[a].weight_drop = 0;
      knobs[a].sweep = 1;
      knobs[a].single_sector = 1;
      knobs[a].max_outstanding = 40;
      knobs[a].ack_delay = 20;
      knobs[a].snoop_delay = 4;
    end
    bkh_ref_release(cycle);
    repeat (warmup) @(posedge clk);
    grants_before = 0;
    for (int a = 0; a < readers; a++) grants_before += got_grants[a];
    read_counter(5, evictions_before);
    repeat (window) @(posedge clk);
    reads = -grants_before;
    for (int a = 0; a < readers; a++) reads += got_grants[a];
    read_counter(5, evictions);
    evictions -= evictions_before;
    figure({test_name, "_sectors_per_cycle"}, real'(reads) / real'(window));
    figure({test_name, "_evictions_per_read"}, real'(evictions) / real'(reads));
    expect_that(reads > 0, "no read completed");
    expect_that(real'(reads) / real'(window) >= target, $sformatf("%0d sectors in %0d cycles, target %0.2f per cycle",
                                                              reads, window, target));
    expect_that(evictions * 10 >= reads * 9, $sformatf("%0d evictions for %0d reads", evictions, reads));
  endtask

  // H4: scatter-adds from every agent to the sectors of a few hot lines
  task automatic test_scatter(input int cycles);
    for (int a = 0; a < AGENTS; a++) begin
      random_agent(a, 1024, 3, 40);
      knobs[a].weight_rd_shared = 0;
      knobs[a].weight_upgrade = 0;
      knobs[a].weight_drop = 0;
      knobs[a].weight_rd_own = 2;
      knobs[a].weight_writeback = 2;
      knobs[a].ack_delay = 20;
    end
    bkh_ref_release(cycle);
    repeat (cycles) @(posedge clk);
    expect_that(bkh_ref_stat("completed") > 100, $sformatf("only %0d sectors completed",
                                                          bkh_ref_stat("completed")));
    figure("h4_worst_latency", real'(bkh_ref_stat("worst_latency")));
    figure("h4_bound", real'(completion_bound));
  endtask

  // H5: requests for a filter victim while its back-invalidation runs
  task automatic test_h5();
    int sets = CFG.sf_sets;
    int ways = CFG.sf_ways;
    int snoops_before;
    int hits = 0;
    for (int round = 0; round < 8; round++) begin
      longint victim = 2048 + round;
      longint at;
      order(0, CMD_REQUEST, window_line(victim), 4'b0011, BKH_REQ_RD_OWN);
      wait_quiet();
      knobs[0].snoop_delay = 150;
      snoops_before = got_snoops[0];
      for (int w = 1; w <= ways; w++)
        order(1, CMD_REQUEST, window_line(victim + longint'(w) * sets), 4'b0001, BKH_REQ_RD_SHARED);
      for (int w = 1; w <= ways; w++) wait_request(1, BKH_REQ_RD_SHARED, at);
      repeat (10) @(posedge clk);
      if (got_snoops[0] != snoops_before) hits++;
      order(0, CMD_REQUEST, window_line(victim), 4'b0100, BKH_REQ_RD_SHARED);
      order(2, CMD_REQUEST, window_line(victim), 4'b0001, BKH_REQ_RD_OWN);
      wait_quiet();
      knobs[0].snoop_delay = 8;
      order(1, CMD_REQUEST, window_line(victim), 4'b0001, BKH_REQ_RD_SHARED);
      order(1, CMD_REQUEST, window_line(victim), 4'b0100, BKH_REQ_RD_OWN);
      wait_quiet();
    end
    figure("h5_rounds_with_eviction_open", real'(hits));
    expect_that(hits > 0, "no round found the victim's back-invalidation open");
  endtask

  // flips both ways with other agents on the same pages; with clash set the two flipping agents share
  // their pages, which software must not do and the home must still answer
  task automatic test_flip(input int cycles, input bit clash);
    int error_grants = 0;
    int flips = 0;
    for (int a = 0; a < AGENTS; a++) begin
      random_agent(a, 4096, 64, 25);
      knobs[a].weight_flip = a < 2 ? 1 : 0;
      knobs[a].flip_hold = 300;
      knobs[a].rsp_stall = 10;
      knobs[a].snp_stall = 10;
      knobs[a].flip_base = clash ? 4096 : 4096 + 32 * a;
      knobs[a].flip_lines = clash ? 64 : 32;
    end
    repeat (cycles / 2) @(posedge clk);
    release_backpressure();
    repeat (cycles / 2) @(posedge clk);
    for (int a = 0; a < AGENTS; a++) begin
      error_grants += got_error_grants[a];
      flips += flips_done[a];
    end
    figure("flip_done", real'(flips));
    figure("flip_error_grants", real'(error_grants));
    expect_that(flips >= 2 || clash, $sformatf("%0d flips done", flips));
    expect_that(error_grants > 0, "no error grant to another agent");
  endtask

  // errors, each recorded once
  task automatic expect_error(input int code, input logic [31:0] count_before);
    logic [31:0] status;
    logic [31:0] count;
    wait_quiet();
    repeat (20) @(posedge clk);
    read_errors(status, count);
    expect_that(status[code], $sformatf("error %0d not in ERR_STATUS %h", code, status));
    expect_that(count == count_before + 1, $sformatf("error %0d counted %0d times", code, count - count_before));
    apb.write(BKH_REG_ERR_STATUS, status);
  endtask

  task automatic test_errors();
    logic [31:0] status;
    logic [31:0] count;
    bk_home_srsp_flit_t flit;
    logic [BKH_LINE_W-1:0] outside = {window_base + 20'h1, 20'h00040};

    read_errors(status, count);
    expect_that(count == 0, $sformatf("ERR_COUNT %0d before any error", count));

    order(0, CMD_BAD_REQUEST, window_line(3000), 4'b0001, BKH_REQ_RD_SHARED, 5);
    expect_error(BKH_ERR_AGENT, count);
    expect_that(got_error_grants[0] == 1, "wrong agent field not answered with an error grant");

    read_errors(status, count);
    order(0, CMD_BAD_REQUEST, outside, 4'b0011, BKH_REQ_RD_OWN);
    expect_error(BKH_ERR_WINDOW, count);
    expect_that(got_error_grants[0] == 2, "address outside the window not answered with an error grant");

    read_errors(status, count);
    flit = '0;
    flit.agent = 4'd1;
    flit.op = BKH_SRSP_SNOOP;
    flit.id = 8'd77;
    flit.mask = 4'b0001;
    flit.last = 1'b1;
    order(1, CMD_RAW_SRSP, '0);
    commands[1][$].srsp = flit;
    expect_error(BKH_ERR_SNP_MATCH, count);

    read_errors(status, count);
    flit.op = BKH_SRSP_COMPACK;
    flit.id = 8'd99;
    order(1, CMD_RAW_SRSP, '0);
    commands[1][$].srsp = flit;
    expect_error(BKH_ERR_ACK_MATCH, count);

    read_errors(status, count);
    order(2, CMD_RAW_WRITEBACK, window_line(3001), 4'b0001);
    expect_error(BKH_ERR_WB_OWNER, count);
    expect_that(got_wb_acks[2] == 1, "write-back from a non-owner not acknowledged");

    read_errors(status, count);
    mem_knobs.read_err = 100;
    order(3, CMD_REQUEST, window_line(3002), 4'b0001, BKH_REQ_RD_SHARED);
    wait_agent(3);
    mem_knobs.read_err = 0;
    expect_error(BKH_ERR_AXI_READ, count);
    expect_that(got_error_grants[3] == 1, "memory read error not answered with an error grant");

    order(4, CMD_REQUEST, window_line(3003), 4'b0001, BKH_REQ_RD_OWN);
    wait_agent(4);
    read_errors(status, count);
    mem_knobs.write_err = 100;
    order(4, CMD_WRITEBACK, window_line(3003), 4'b0001);
    wait_agent(4);
    mem_knobs.write_err = 0;
    expect_error(BKH_ERR_AXI_WRITE, count);
    expect_that(got_wb_acks[4] == 1, "write-back with a memory write error not acknowledged");

    // traffic still flows afterwards
    order(5, CMD_REQUEST, window_line(3003), 4'b0001, BKH_REQ_RD_SHARED);
    order(5, CMD_REQUEST, window_line(3002), 4'b0001, BKH_REQ_RD_SHARED);
    wait_quiet();
    expect_that(got_grants[5] == 2, "no grants after the errors");
    read_errors(status, count);
    expected_errors = int'(count);
  endtask

  // reset in mid-traffic, then a request and a register access in the first cycle after it
  task automatic test_reset();
    logic [31:0] id;
    int grants_before;
    for (int round = 0; round < 3; round++) begin
      for (int a = 0; a < AGENTS; a++) begin
        random_agent(a, 0, 128, 30);
        knobs[a].weight_flip = a == 0 ? 1 : 0;
      end
      repeat (1500 + 700 * round) @(posedge clk);
      idle_agents();
      window_state = 0;
      rst_n = 1'b0;
      repeat (3) @(posedge clk);
      bkh_ref_reset();
      for (int a = 0; a < AGENTS; a++) commands[a].delete();
      order(round % AGENTS, CMD_REQUEST, window_line(200 + round), 4'b0001, BKH_REQ_RD_SHARED);
      grants_before = got_grants[round % AGENTS];
      @(negedge clk) rst_n = 1'b1;
      fork
        begin
          longint first;
          longint at;
          @(posedge clk) first = cycle;
          wait_request(round % AGENTS, BKH_REQ_RD_SHARED, at);
          expect_that(at - first >= CFG.init_cycles && at - first <= CFG.init_cycles + 4,
                      $sformatf("request of the first cycle taken %0d cycles after reset, initialization %0d",
                                at - first, CFG.init_cycles));
        end
      join_none
      apb.read(BKH_REG_ID, id);
      expect_that(id == BKH_ID_VALUE, $sformatf("ID %h after reset", id));
      wait_init();
      set_window();
      wait_quiet();
      expect_that(got_grants[round % AGENTS] > grants_before, "request of the first cycle never answered");
    end
    for (int a = 0; a < AGENTS; a++) random_agent(a, 0, 128, 30);
    repeat (3000) @(posedge clk);
  endtask

  // latency figures, one transaction at a time
  task automatic test_latency();
    longint at;
    longint to_ar;
    longint to_grant;
    longint to_snoop;
    longint worst_ar = 0;
    longint worst_grant = 0;
    longint worst_snoop = 0;
    logic [BKH_AXI_ID_W-1:0] id;
    bkh_ref_release(cycle);
    for (int i = 0; i < 8; i++) begin
      logic [BKH_LINE_W-1:0] line = window_line(4096 + 9 * i);
      order(0, CMD_REQUEST, line, 4'b0001, BKH_REQ_RD_SHARED);
      wait_request(0, BKH_REQ_RD_SHARED, at);
      do @(posedge clk); while (!(axi_ar_valid && axi_ar.addr[BKH_ADDR_W-1:8] == line));
      to_ar = cycle - at;
      id = axi_ar.id;
      do @(posedge clk); while (!(axi_r_valid && axi_r_ready && axi_r.id == id));
      at = cycle;
      do @(posedge clk); while (!agt_rsp_valid[0]);
      to_grant = cycle - at;
      wait_quiet();
      if (to_ar > worst_ar) worst_ar = to_ar;
      if (to_grant > worst_grant) worst_grant = to_grant;
    end
    for (int i = 0; i < 8; i++) begin
      logic [BKH_LINE_W-1:0] line = window_line(4200 + 9 * i);
      order(1, CMD_REQUEST, line, 4'b0001, BKH_REQ_RD_OWN);
      wait_quiet();
      order(0, CMD_REQUEST, line, 4'b0001, BKH_REQ_RD_OWN);
      wait_request(0, BKH_REQ_RD_OWN, at);
      do @(posedge clk); while (!agt_snp_valid[1]);
      to_snoop = cycle - at;
      wait_quiet();
      if (to_snoop > worst_snoop) worst_snoop = to_snoop;
    end
    figure("request_to_ar", real'(worst_ar));
    figure("r_to_grant", real'(worst_grant));
    figure("request_to_snoop", real'(worst_snoop));
    expect_that(worst_ar <= 8, $sformatf("request to AR took %0d cycles, budget 8", worst_ar));
    expect_that(worst_grant <= 4, $sformatf("R beat to grant took %0d cycles, budget 4", worst_grant));
    expect_that(worst_snoop <= 8, $sformatf("request to snoop took %0d cycles, budget 8", worst_snoop));
  endtask

  initial begin
    int cycles;
    int stall;
    int warmup;
    int window;
    int traced;
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 400000;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    if (!$value$plusargs("stall=%d", stall)) stall = 20;
    if (!$value$plusargs("warmup=%d", warmup)) warmup = 45000;
    if (!$value$plusargs("window=%d", window)) window = 20000;
    test_checks = 0;
    check_counters = 1;
    test_failures = 0;
    expected_errors = 0;
    cycle = 0;
    if (!$value$plusargs("bound=%d", completion_bound)) completion_bound = bound_for(64);
    bkh_ref_setup(AGENTS, CFG.snoops, completion_bound);
    if ($value$plusargs("trace=%h", traced)) bkh_ref_trace(traced);
    idle_agents();
    start_bench();
    case (test_name)
      "smoke": begin
        bkh_ref_release(cycle);
        test_smoke();
      end
      "random": test_random(256, cycles, stall);
      "small": test_random(512, cycles, stall);
      "h1": test_h1();
      "h2": test_h2();
      "h3": test_read_rate(256, cycles / 2, cycles / 2, AGENTS, 0.0);
      "h4": test_scatter(cycles);
      "h5": test_h5();
      "flip": begin
        expected_errors = -1;
        test_flip(cycles, 0);
      end
      "flip_clash": begin
        expected_errors = -1;
        test_flip(cycles, 1);
      end
      "errors": test_errors();
      "reset": begin
        expected_errors = -1;
        check_counters = 0;
        test_reset();
      end
      "latency": test_latency();
      "cases": test_cases();
      "perf_rd": test_read_rate(8192, warmup, window, 8, 0.8);
      "wb_owner_end": test_wb_owner_end();
      "wb_race": test_wb_race();
      "race_random": test_race_random(cycles);
      "ack_reuse": test_ack_reuse();
      "rsp_hold": test_rsp_hold();
      "snp_hold": test_snp_hold();
      "slots_held": test_slots_held();
      "ready_under_load": test_ready_under_load(cycles);
      "held_random": test_held_random(cycles);
      "b2b_line": test_b2b_line();
      "b2b_random": test_b2b_random(cycles);
      "txn_mix": test_txn_mix(cycles);
      "small_full": test_small_full(cycles);
      "small_edges": test_small_edges();
      "release_answers": begin
        test_release_answers();
        flow_finish();
      end
      "inv_kept": begin
        test_inv_kept();
        flow_finish();
      end
      "error_pairs": begin
        test_error_pairs();
        flow_finish();
      end
      "snoop_data_held": test_snoop_data_held();
      "wb_data_held": test_wb_data_held();
      "snoop_room_held": test_snoop_room_held();
      "held_snp_room": test_held_snp_room();
      "error_once": begin
        test_error_once();
        flow_finish();
      end
      "axi_id_repeat": test_axi_id_repeat(cycles, 30);
      "snp_err": test_snp_err();
      "ack_err_addr": test_ack_err_addr();
      "ack_err_waiting": test_ack_err_waiting();
      default: $fatal(1, "no test named %s", test_name);
    endcase
    finish_test();
  end
