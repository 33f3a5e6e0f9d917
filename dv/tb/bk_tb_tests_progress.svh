  // starvation patterns against the completion bound

  localparam int FP_REASONS = 8;

  longint fp_parks[BK_PORTS][FP_REASONS];
  longint fp_claims;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int port = 0; port < BK_PORTS; port++)
      for (int reason = 0; reason < FP_REASONS; reason++) fp_parks[port][reason] = 0;
      fp_claims = 0;
    end else begin
      fp_claims += longint'($countones(tb_top.g_inst[0].fp_replay_claim));
      for (int pipe = 0; pipe < BK_PIPES; pipe++) begin
        if (tb_top.g_inst[0].fp_park_valid[pipe] && tb_top.g_inst[0].fp_park[pipe].park &&
            tb_top.g_inst[0].fp_park[pipe].op.kind == BK_KIND_REQ) begin
          fp_parks[tb_top.g_inst[0].fp_park[pipe].op.port][tb_top.g_inst[0].fp_park[pipe].reason]++;
        end
      end
    end
  end

  // a pattern that was never built proves nothing, so it fails the test
  function automatic void fp_expect_parks(input int first_port, input int last_port, input bk_wait_e reason,
                                          input string what);
    longint total;
    total = 0;
    for (int port = first_port; port <= last_port; port++) total += fp_parks[port][reason];
    $display("%0d parks of ports %0d to %0d with reason %0d (%s)", total, first_port, last_port, reason, what);
    if (total == 0) tb_error($sformatf("pattern not built: no park with reason %0d (%s)", reason, what));
  endfunction

  function automatic eng_cfg_t fp_set_traffic(input int base, input int stride, input int lines);
    eng_cfg_t fp_config;
    fp_config = traffic();
    fp_config.read_pct = 100;
    fp_config.write_pct = 0;
    fp_config.fp_pct = 0;
    fp_config.int_pct = 0;
    fp_config.full_line_pct = 0;
    fp_config.random_len_pct = 0;
    fp_config.base_line = base;
    fp_config.stride = stride;
    fp_config.lines = lines;
    fp_config.hot_lines = 0;
    fp_config.max_outstanding = 16;
    fp_config.valid_gap_pct = 0;
    // responses are taken at once, so that the bound counts every request from its acceptance
    fp_config.rsp_stall_pct = 0;
    return fp_config;
  endfunction

  task automatic fp_run_and_drain(input string what);
    wait_cycles(run_cycles);
    stop_traffic();
    wait_idle(4 * wd_bound);
    $display("%s: worst request latency %0d cycles (%s), bound %0d", what, latency_worst, latency_worst_what,
             completion_bound());
  endtask

  // every port misses on fresh lines of one set, so that the set stays full and every freed way is
  // wanted by parked and by new misses
  task automatic fp_test_ways();
    eng_cfg_t fp_config;
    fp_config = fp_set_traffic(BASE_LINE + 9, CFG.sets, 4096);
    fp_config.read_pct = 80;
    fp_config.write_pct = 20;
    set_traffic(0, BK_PORTS - 1, ENG_RANDOM, fp_config);
    fp_run_and_drain("full set");
    fp_expect_parks(0, BK_PORTS - 1, BK_WAIT_WAYS, "every way of the set active");
  endtask

  // three ports read single sectors of as many lines as the set has ways while the third agent takes
  // them away, so that their entries keep merging new sector requests, and port 0 misses on other lines
  // of the set
  task automatic fp_test_merge();
    eng_cfg_t fp_config;
    fp_config = fp_set_traffic(BASE_LINE + 11, CFG.sets, CFG.ways);
    set_traffic(1, BK_PORTS - 1, ENG_RANDOM, fp_config);
    fp_config = fp_set_traffic(BASE_LINE + 11 + CFG.ways * CFG.sets, CFG.sets, 4096);
    fp_config.max_outstanding = 4;
    set_traffic(0, 0, ENG_RANDOM, fp_config);
    host_third_base_line = BASE_LINE + 11;
    host_third_stride = CFG.sets;
    host_third_lines = CFG.ways;
    host_third_permille = 200;
    fp_run_and_drain("merging entries");
    host_third_permille = 0;
    fp_expect_parks(0, 0, BK_WAIT_WAYS, "port 0 behind entries that keep merging");
  endtask

  // three ports add to sector 0 of two lines while port 0 reads it, and the host snoops the lines so
  // that the reads park and replay between the adds
  task automatic fp_test_replay();
    eng_cfg_t fp_config;
    longint fp_limit;
    fp_config = fp_set_traffic(BASE_LINE + 13, 2, 2);
    fp_config.read_pct = 0;
    fp_config.int_pct = 100;
    fp_config.fixed_sector = 0;
    // one request a port keeps the unordered adds to a sector within what the reference model tracks
    fp_config.max_outstanding = 1;
    set_traffic(1, BK_PORTS - 1, ENG_RANDOM, fp_config);
    fp_config.read_pct = 100;
    fp_config.int_pct = 0;
    set_traffic(0, 0, ENG_RANDOM, fp_config);
    fp_limit = cycle + run_cycles;
    while (cycle < fp_limit && tb_errors < 20) begin
      wait_cycles(longint'($urandom_range(160, 64)));
      third_q.push_back('{op: rand_pct(50) ? THIRD_SNOOP_INV : THIRD_SNOOP_SHARED,
                        line: line_of(BASE_LINE + 13 + 2 * int'($urandom_range(1))), mask: 4'b0001,
                        broadcast: 1'b1, write: 1'b0});
    end
    stop_traffic();
    wait_idle(4 * wd_bound);
    $display("replays among adds: worst request latency %0d cycles (%s), bound %0d", latency_worst,
             latency_worst_what, completion_bound());
    fp_expect_parks(0, 0, BK_WAIT_SECTOR, "port 0 reads parked on a pending sector");
    $display("%0d cycles with a replay holding a claim", fp_claims);
    if (fp_claims == 0) tb_error("pattern not built: no replay held a claim");
  endtask
