  // snoops of both kinds meet dirty lines on their way out: one set is overfilled with stores while
  // the third agent reads, owns and snoops the same lines, and every snoop goes to both instances
  task automatic test_cov_snoop_evict();
    eng_cfg_t config_new;
    config_new = traffic();
    config_new.read_pct = 20;
    config_new.write_pct = 50;
    config_new.fp_pct = 15;
    config_new.int_pct = 15;
    config_new.full_line_pct = 30;
    config_new.random_len_pct = 10;
    config_new.lines = 2 * CFG.ways + 8;
    config_new.stride = CFG.sets;
    config_new.hot_lines = 0;
    config_new.max_outstanding = 4;
    host_third_permille = 100;
    host_broadcast_pct = 100;
    host_third_base_line = BASE_LINE;
    host_third_lines = config_new.lines;
    host_third_stride = CFG.sets;
    // a held request channel keeps write-backs queued in the block after they count as sent
    host_req_stall_pct = 30;
    test_random(0, ENGINES - 1, config_new);
  endtask

  // two pages flip back and forth under traffic from all four ports of one instance, so that
  // flips in both directions start with misses and fills of the page in flight
  task automatic test_cov_flip_storm();
    eng_cfg_t config_new;
    longint limit;
    int flips;
    bias_enable_window(0);
    bias_flip(0, 40, 1);
    config_new = traffic();
    config_new.base_line = bias_line(40, 0);
    config_new.lines = 32;
    config_new.hot_lines = 0;
    config_new.max_outstanding = 8;
    config_new.valid_gap_pct = 5;
    config_new.rsp_stall_pct = 5;
    set_traffic(0, BK_PORTS - 1, ENG_RANDOM, config_new);
    limit = cycle + run_cycles;
    flips = 0;
    while (cycle < limit && tb_errors < 20) begin
      int page;
      wait_cycles(longint'(100 + $urandom_range(400)));
      page = 40 + int'($urandom_range(1));
      bias_flip(0, page, bias_of(0, page) != PAGE_DEVICE);
      flips++;
    end
    stop_traffic();
    wait_idle(wd_bound);
    $display("flip storm: %0d flips", flips);
    bias_expect_errors(0, 0, 0, 0, "flips under traffic");
    bias_restore();
  endtask

  // snoops of both kinds to device-bias lines whose sectors are dirty, clean and absent: each is
  // answered with the error bit and error 5, and the line keeps its data, dirty sectors included
  task automatic test_cov_device_snoop();
    bias_enable_window(0);
    bias_flip(0, 48, 1);
    for (int round = 0; round < 16; round++) begin
      int line;
      line = bias_line(48, round);
      push(0, request(BK_OP_WRITE, line, 0, 128));
      push(1, request(BK_OP_READ, line, 128, 64));
      wait_idle(wd_bound);
      bias_raw_snoop(0, line, (round % 2 == 0) ? BK_SNP_INV : BK_SNP_SHARED, 4'(1 + round % 15));
      push(2, request(BK_OP_READ, line, 0, 256));
      push(3, request(line_of(line)[1] ? BK_OP_ADD_INT32 : BK_OP_ADD_FP32, line, 64, 128));
      push(2, request(BK_OP_READ, line, 0, 256));
      wait_idle(wd_bound);
    end
    bias_flip(0, 48, 0);
    bias_expect_errors(0, 0, 0, 0, "snoops of device-bias lines");
  endtask
