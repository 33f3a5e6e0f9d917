  // the two instances with bk_home as the home of the window lines and the host model for the rest

  task automatic home_read(input logic [11:0] addr, output logic [31:0] data);
    tb_top.u_home_apb.read(addr, data);
  endtask

  task automatic home_counter(input int index, output longint value);
    logic [31:0] low;
    logic [31:0] high;
    home_read(bk_home_pkg::BKH_REG_COUNTER_BASE + 12'(4 * index), low);
    home_read(bk_home_pkg::BKH_REG_CNT_HI, high);
    value = longint'({high, low});
  endtask

  task automatic home_setup();
    logic [31:0] status;
    int polls;
    polls = 0;
    do begin
      home_read(bk_home_pkg::BKH_REG_STATUS, status);
      polls++;
    end while (!status[0] && polls < 10000);
    if (!status[0]) tb_error("bk_home: initialization not done");
    tb_top.u_home_apb.write(bk_home_pkg::BKH_REG_WINDOW_HI, 32'(window_base[BK_LINE_W-1:24]));
    tb_top.u_home_apb.write(bk_home_pkg::BKH_REG_WINDOW_LO, {window_base[23:20], 27'd0, 1'b1});
    bias_enable_window(0);
    bias_enable_window(1);
  endtask

  task automatic test_home_system();
    eng_cfg_t window_traffic;
    eng_cfg_t host_traffic;
    eng_cfg_t adds;
    longint done_cycle;
    longint value;
    logic [31:0] errors;
    int page;
    page = 32;
    home_setup();

    // sharing and ownership transfers on window lines, with one port of each instance on host lines
    window_traffic = traffic();
    window_traffic.base_line = bias_line(0, 0);
    window_traffic.lines = 512;
    window_traffic.hot_lines = 16;
    window_traffic.hot_pct = 50;
    // few requests a port keep the unordered stores to a sector within what the reference model tracks
    window_traffic.max_outstanding = 4;
    host_traffic = traffic();
    set_traffic(0, 2, ENG_RANDOM, window_traffic);
    set_traffic(BK_PORTS, BK_PORTS + 2, ENG_RANDOM, window_traffic);
    set_traffic(3, 3, ENG_RANDOM, host_traffic);
    set_traffic(BK_PORTS + 3, BK_PORTS + 3, ENG_RANDOM, host_traffic);
    run_random(run_cycles / 2);

    // scatter-adds of both instances to four window lines
    adds = window_traffic;
    adds.read_pct = 10;
    adds.write_pct = 0;
    // integer adds commute, so the reference model keeps few legal values for the hot sectors
    adds.fp_pct = 0;
    adds.int_pct = 90;
    adds.lines = 4;
    adds.max_outstanding = 1;
    adds.hot_lines = 4;
    set_traffic(0, ENGINES - 1, ENG_RANDOM, adds);
    run_random(run_cycles / 2);
    stop_traffic();
    wait_idle(wd_bound);

    // a window page goes to device bias on instance 0 and back, with both instances on it before and after
    bias_page_traffic(0, page, 32, 2);
    bias_page_traffic(1, page, 32, 2);
    wait_idle(wd_bound);
    bias_flip_start(0, page, 1);
    bias_flip_wait(0, page, 1, done_cycle);
    bias_page_traffic(0, page, 48, 2);
    wait_idle(wd_bound);
    bias_flip_start(0, page, 0);
    bias_flip_wait(0, page, 0, done_cycle);
    bias_page_traffic(1, page, 32, 2);
    bias_page_traffic(0, page, 32, 2);
    wait_idle(wd_bound);

    // every dirty window sector reaches memory through bk_home before the host model's final sweep
    for (int inst = 0; inst < AGENTS; inst++) begin
      bias_walk_start(inst, bias_line(0, 0), bias_line(16'hffff, 15), 1);
      bias_walk_wait(inst);
    end
    wait_idle(wd_bound);

    home_read(bk_home_pkg::BKH_REG_ERR_COUNT, errors);
    if (errors != 0) tb_error($sformatf("bk_home recorded %0d errors", errors));
    for (int i = 0; i < 5; i++) begin
      home_counter(i, value);
      $display("bk_home counter %0d: %0d", i, value);
      if (i != 2 && value == 0) tb_error($sformatf("bk_home counter %0d is zero after the system test", i));
    end
    $display("bk_home memory: %0d reads, %0d writes", tb_top.u_home_mem.reads_done, tb_top.u_home_mem.writes_done);
  endtask
