// bench records carry whole messages and requests, of which each check reads only some fields
/* verilator lint_off UNUSEDSIGNAL */
module bk_tb_tests
  import bk_pkg::*;
  import bk_tb_pkg::*;
#(
    parameter bk_cfg_t CFG = BK_CFG_DEFAULT,
    parameter string DEFAULT_TEST = "smoke"
) (
    input  logic clk,
    output logic rst_n,
    input  logic init_busy
);

  localparam int BASE_LINE = 32'h4_0000;
  localparam int LINES = CFG.sets * CFG.ways;
  localparam int DRAIN_WINDOW = 256;

  string test_name;
  longint run_cycles;
  bit allow_saturation;

  // basic steps

  task automatic wait_cycles(input longint count);
    for (longint i = 0; i < count; i++) @(posedge clk);
  endtask

  task automatic do_reset(input int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    bk_dpi_resync();
    for (int key = 0; key < ENGINES; key++) begin
      first_ready_cycle[key] = -1;
      dir_q[key].delete();
    end
    third_q.delete();
    race_q.delete();
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
    while (init_busy) @(posedge clk);
  endtask

  function automatic eng_cfg_t traffic();
    eng_cfg_t config_new;
    config_new.read_pct = 50;
    config_new.write_pct = 25;
    config_new.fp_pct = 12;
    config_new.int_pct = 13;
    config_new.full_line_pct = 10;
    config_new.random_len_pct = 20;
    config_new.error_pct = 0;
    config_new.base_line = BASE_LINE;
    config_new.lines = 2 * LINES;
    config_new.stride = 1;
    config_new.hot_lines = CFG.sets / 2;
    config_new.hot_pct = 50;
    config_new.max_outstanding = 16;
    config_new.valid_gap_pct = 20;
    config_new.rsp_stall_pct = 20;
    config_new.fixed_sector = -1;
    return config_new;
  endfunction

  function automatic void set_traffic(input int first_key, input int last_key, input eng_mode_e mode,
                                      input eng_cfg_t config_new);
    for (int key = first_key; key <= last_key; key++) begin
      eng_cfg[key]  = config_new;
      eng_mode[key] = mode;
    end
  endfunction

  function automatic void stop_traffic();
    for (int key = 0; key < ENGINES; key++) if (eng_mode[key] == ENG_RANDOM) eng_mode[key] = ENG_IDLE;
  endfunction

  function automatic logic [511:0] words();
    logic [511:0] value;
    for (int lane = 0; lane < 16; lane++)
    value[lane*32+:32] = bk_dpi_fp32_of_int($signed($urandom_range(2000)) - 1000);
    return value;
  endfunction

  function automatic tb_req_t request(input bk_eng_op_e op, input int line, input int offset,
                                      input int length);
    tb_req_t result;
    result = '0;
    result.opcode = op;
    result.addr = {line_of(line), 8'(offset)};
    result.len = 9'(length);
    for (int s = 0; s < 4; s++) begin
      result.strb[s] = '1;
      if (op == BK_OP_ADD_FP32 || op == BK_OP_ADD_INT32) begin
        for (int lane = 0; lane < 16; lane++)
        result.data[s][lane*32+:32] = (op == BK_OP_ADD_FP32) ?
            bk_dpi_fp32_of_int($signed($urandom_range(200)) - 100) : $urandom_range(2000) - 1000;
      end else begin
        result.data[s] = words();
      end
    end
    return result;
  endfunction

  function automatic void push(input int key, input tb_req_t item);
    if (eng_mode[key] != ENG_DIRECTED) begin
      eng_mode[key] = ENG_DIRECTED;
      eng_cfg[key] = traffic();
      eng_cfg[key].max_outstanding = 64;
    end
    dir_q[key].push_back(item);
  endfunction

  function automatic bit engines_idle();
    for (int key = 0; key < ENGINES; key++) if (dir_q[key].size() != 0 || eng_outstanding[key] != 0) return 0;
    return 1;
  endfunction

  task automatic wait_idle(input longint limit);
    longint start;
    start = cycle;
    while (!engines_idle() || host_busy != 0 || third_q.size() != 0) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        tb_error($sformatf("bench not idle after %0d cycles", limit));
        for (int key = 0; key < ENGINES; key++)
        if (eng_outstanding[key] != 0 || dir_q[key].size() != 0)
          $display("  engine %0d: %0d outstanding, %0d queued", key, eng_outstanding[key], dir_q[key].size());
        $display("  host busy %0d", host_busy);
        return;
      end
    end
  endtask

  task automatic wait_port(input int key, input longint limit);
    longint start;
    start = cycle;
    while (dir_q[key].size() != 0 || eng_outstanding[key] != 0) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        tb_error($sformatf("engine %0d not idle after %0d cycles", key, limit));
        return;
      end
    end
  endtask

  // end of test: every copy is snooped out and the home value compared with the reference model
  task automatic drain_and_check();
    bit lines[longint];
    int count;
    longint checks;
    longint saturations;
    longint max_configs;
    longint swept;
    stop_traffic();
    host_third_permille = 0;
    wait_idle(4 * wd_bound);
    count = bk_dpi_sector_count();
    for (int i = 0; i < count; i++) lines[bk_dpi_sector_addr(i)>>8] = 1;
    // the host model scans its whole queue every cycle, so the sweep is fed a window at a time
    swept = cycle;
    foreach (lines[line]) begin
      while (host_busy + third_q.size() >= DRAIN_WINDOW && cycle - swept <= 4 * wd_bound) @(posedge clk);
      third_q.push_back('{op: THIRD_SNOOP_INV, line: line[BK_LINE_W-1:0], mask: 4'hf, broadcast: 1'b1,
                        write: 1'b0});
    end
    wait_idle(4 * wd_bound + 16 * longint'(lines.size()));
    $display("final snoops: %0d lines in %0d cycles", lines.size(), cycle - swept);
    for (int i = 0; i < count; i++) begin
      longint addr;
      logic [511:0] value;
      int result;
      addr = bk_dpi_sector_addr(i);
      bk_dpi_store_read(addr, value);
      result = bk_dpi_final(addr, value);
      if (result == REF_MISMATCH) begin
        tb_error($sformatf("home value of sector 0x%012h after the final snoops is not a legal value", addr));
        bk_dpi_explain(addr, value);
      end else if (result == REF_ORDER) begin
        tb_error($sformatf("sector 0x%012h still has operations open at the end", addr));
      end
    end
    bk_dpi_stats(checks, saturations, max_configs);
    $display("reference model: %0d sectors, %0d checks, %0d saturated, at most %0d legal values", count,
             checks, saturations, max_configs);
    if (saturations != 0 && !allow_saturation)
      tb_error($sformatf("%0d sectors outgrew the reference model, so their checks were skipped", saturations
               ));
  endtask

  function automatic void report();
    for (int key = 0; key < ENGINES; key++) begin
      if (eng_accepted[key] == 0) continue;
      $display(
          "engine %0d.%0d: %0d accepted, %0d completed, %0d beats, %0d errors, first beat %0d..%0d, age %0d, store age %0d",
          key / BK_PORTS, key % BK_PORTS, eng_accepted[key], eng_completed[key], eng_beats[key],
          eng_err_rsp[key], eng_lat_first_min[key], eng_lat_first_max[key], eng_max_age[key],
          eng_max_store_age[key]);
    end
    for (int a = 0; a < AGENTS; a++)
    $display(
        "host link %0d: %0d grants, %0d write-backs, %0d snoops, %0d bytes in, %0d bytes out",
        a,
        host_grants[a],
        host_writebacks[a],
        host_snoops[a],
        host_bytes_in[a],
        host_bytes_out[a]
    );
    latency_report();
  endfunction

  task automatic finish_test();
    drain_and_check();
    report();
    if (tb_errors == 0) $display("PASS");
    else $display("FAIL: %0d errors", tb_errors);
    $finish;
  endtask

  // registers

  task automatic apb(input int inst, input bit write, input logic [11:0] addr, input logic [31:0] data_in,
                     output logic [31:0] data_out, output bit error);
    apb_rsp_t result;
    apb_q[inst].push_back('{write: write, addr: addr, data: data_in});
    while (apb_result[inst].size() == 0) @(posedge clk);
    result = apb_result[inst].pop_front();
    data_out = result.data;
    error = result.error || !result.done;
  endtask

  task automatic read_reg(input int inst, input logic [11:0] addr, output logic [31:0] data);
    bit error;
    apb(inst, 0, addr, '0, data, error);
    if (error) tb_error($sformatf("apb %0d: read of 0x%03h failed", inst, addr));
  endtask

  task automatic read_counter(input int inst, input int index, output longint value);
    logic [31:0] low;
    logic [31:0] high;
    read_reg(inst, 12'(12'h100 + 8 * index), low);
    read_reg(inst, 12'(12'h104 + 8 * index), high);
    value = longint'({high, low});
  endtask

  // random traffic

  task automatic run_random(input longint cycles);
    longint start;
    start = cycle;
    while (cycle - start < cycles) begin
      @(posedge clk);
      if (tb_errors > 20) break;
    end
  endtask

  task automatic test_random(input int first_key, input int last_key, input eng_cfg_t config_new);
    set_traffic(first_key, last_key, ENG_RANDOM, config_new);
    run_random(run_cycles);
  endtask

  // directed cases

  task automatic test_smoke();
    tb_req_t item;
    push(0, request(BK_OP_WRITE, BASE_LINE, 0, 256));
    push(0, request(BK_OP_READ, BASE_LINE, 0, 256));
    push(0, request(BK_OP_READ, BASE_LINE + 1, 64, 64));
    push(0, request(BK_OP_ADD_INT32, BASE_LINE + 1, 64, 64));
    push(0, request(BK_OP_READ, BASE_LINE + 1, 0, 256));
    item = request(BK_OP_WRITE, BASE_LINE + 2, 5, 100);
    item.strb[1] = 64'h00ff_00ff_00ff_00ff;
    push(1, item);
    push(1, request(BK_OP_READ, BASE_LINE + 2, 0, 256));
    push(BK_PORTS, request(BK_OP_READ, BASE_LINE, 0, 256));
    push(BK_PORTS, request(BK_OP_ADD_FP32, BASE_LINE + 3, 128, 64));
    push(BK_PORTS, request(BK_OP_READ, BASE_LINE + 3, 128, 64));
    wait_idle(wd_bound);
  endtask

  task automatic test_hit_miss();
    eng_cfg_t config_new;
    for (int i = 0; i < 32; i++) begin
      int line;
      line = BASE_LINE + i;
      push(i % 4, request(BK_OP_READ, line, 64 * (i % 4), 64));
      push(i % 4, request(BK_OP_READ, line, 64 * (i % 4), 64));
      push(i % 4, request(BK_OP_WRITE, line, 64 * (i % 4), 64));
      push(i % 4, request(BK_OP_WRITE, line, 64 * ((i + 1) % 4), 64));
      push(i % 4, request(BK_OP_ADD_INT32, line | 2, 0, 256));
      push(i % 4, request(BK_OP_ADD_FP32, line & ~2, 0, 128));
      push(i % 4, request(BK_OP_READ, line, 0, 256));
    end
    wait_idle(wd_bound);
    config_new = traffic();
    config_new.hot_lines = 16;
    config_new.lines = LINES / 2;
    test_random(0, BK_PORTS - 1, config_new);
  endtask

  task automatic test_sharing();
    eng_cfg_t config_new;
    for (int i = 0; i < 16; i++) begin
      int line;
      line = BASE_LINE + 4 * i;
      push(0, request(BK_OP_READ, line, 0, 256));
      push(BK_PORTS, request(BK_OP_READ, line, 0, 256));
      wait_idle(wd_bound);
      push(BK_PORTS + 1, request(BK_OP_WRITE, line, 64 * (i % 4), 64));
      wait_idle(wd_bound);
      push(1, request(BK_OP_READ, line, 0, 256));
      push(2, request(BK_OP_ADD_INT32, line | 2, 0, 64));
      push(BK_PORTS + 2, request(BK_OP_ADD_INT32, line | 2, 0, 64));
      wait_idle(wd_bound);
    end
    config_new = traffic();
    config_new.lines = 32;
    config_new.hot_lines = 8;
    config_new.read_pct = 40;
    config_new.write_pct = 30;
    config_new.max_outstanding = 4;
    test_random(0, ENGINES - 1, config_new);
  endtask

  // an invalidating snoop overtakes the agent's own ownership request for the same sector
  task automatic test_race_snoop_own();
    for (int i = 0; i < 24; i++) begin
      int line;
      int sector;
      line   = BASE_LINE + 8 * i;
      sector = i % 4;
      if (i % 2 == 0) begin
        push(0, request(BK_OP_READ, line, 0, 256));
        push(BK_PORTS, request(BK_OP_READ, line, 0, 256));
        wait_idle(wd_bound);
      end
      race_q.push_back('{op: THIRD_OWN, line: line_of(line), mask: 4'(1 << sector), broadcast: 1'b1,
                       write: 1'b1});
      push(0, request(BK_OP_WRITE, line, 64 * sector, 64));
      push(0, request(BK_OP_READ, line, 0, 256));
      push(BK_PORTS, request(BK_OP_READ, line, 64 * sector, 64));
      wait_idle(wd_bound);
    end
  endtask

  // the set is filled until the dirty line leaves, then a store hits one of its other sectors
  task automatic test_victim_store(input bit same_sector);
    for (int round = 0; round < 6; round++) begin
      int line;
      bit seen;
      line = BASE_LINE + round + 3;
      push(0, request(BK_OP_WRITE, line, 64, 192));
      wait_idle(wd_bound);
      for (int k = 1; k <= CFG.ways; k++) push(0, request(BK_OP_READ, line + k * CFG.sets, 0, 64));
      if (same_sector) begin
        // the evicted sectors themselves, while the victim buffer and then the tracker hold them
        push(0, request(BK_OP_READ, line, 64, 64));
        push(1, request(BK_OP_WRITE, line, 128, 64));
        wait_cycles(longint'(40 * round));
        push(2, request(BK_OP_READ, line, 64, 192));
        wait_idle(wd_bound);
        continue;
      end
      push(0, request(BK_OP_WRITE, line, 0, 64));
      push(1, request(BK_OP_READ, line, 64, 64));
      wait_idle(wd_bound);
      push(0, request(BK_OP_READ, line, 0, 256));
      wait_idle(wd_bound);
      seen = 0;
      for (int i = 0; i < host_req_log_line.size(); i++)
      if (host_req_log_line[i] == longint'(line) && host_req_log_agent[i] == 0 &&
          host_req_log_mask[i] == 4'b0001 && host_req_log_op[i] != BK_HREQ_WRITEBACK)
        seen = 1;
      if (!seen)
        tb_error($sformatf("store to sector 0 of line 0x%010h did not request that sector alone", line));
    end
  endtask

  // a one-sector upgrade while the host invalidates the line's other shared sectors
  task automatic test_upgrade_race();
    for (int i = 0; i < 24; i++) begin
      int line;
      int sector;
      logic [3:0] others;
      line   = BASE_LINE + 16 * i + 1;
      sector = i % 4;
      others = ~(4'(1) << sector);
      if (i >= 12) others = 4'hf;
      push(0, request(BK_OP_READ, line, 0, 256));
      push(BK_PORTS, request(BK_OP_READ, line, 0, 256));
      wait_idle(wd_bound);
      race_q.push_back('{op: (i % 3 == 0) ? THIRD_SNOOP_INV : THIRD_OWN, line: line_of(line), mask: others,
                       broadcast: 1'b0, write: 1'b1});
      push(0, request(BK_OP_WRITE, line, 64 * sector, 64));
      push(0, request(BK_OP_READ, line, 0, 256));
      push(BK_PORTS, request(BK_OP_READ, line, 0, 256));
      wait_idle(wd_bound);
    end
  endtask

  // counterexamples of the host protocol model that need no bias flip, replayed from the ports
  task automatic test_host_cases();
    for (int round = 0; round < 4; round++) begin
      int line;

      // snoop_pending: the evicted agent's new request is ordered after the other agent's
      line = BASE_LINE + 9 + round;
      push(0, request(BK_OP_READ, line, 0, 64));
      wait_idle(wd_bound);
      for (int k = 1; k <= CFG.ways; k++) push(0, request(BK_OP_READ, line + k * CFG.sets, 0, 64));
      wait_idle(wd_bound);
      defer_q.push_back('{agent: 0, line: line_of(line), cycles: 150});
      push(0, request(BK_OP_READ, line, 0, 64));
      wait_cycles(20);
      push(BK_PORTS, request(BK_OP_READ, line, 0, 64));
      wait_idle(wd_bound);
      push(1, request(BK_OP_READ, line, 0, 64));
      wait_idle(wd_bound);

      // upgrade_lost_copy: both agents upgrade one shared sector and the host orders agent 1 first
      line = BASE_LINE + 30 + round;
      push(0, request(BK_OP_READ, line, 64, 64));
      wait_idle(wd_bound);
      push(BK_PORTS, request(BK_OP_READ, line, 64, 64));
      wait_idle(wd_bound);
      defer_q.push_back('{agent: 0, line: line_of(line), cycles: 150});
      push(0, request(BK_OP_ADD_INT32, line | 2, 64, 64));
      push(BK_PORTS, request(BK_OP_ADD_INT32, line | 2, 64, 64));
      push(0, request(BK_OP_WRITE, line, 64, 32));
      push(BK_PORTS, request(BK_OP_WRITE, line, 96, 32));
      wait_idle(wd_bound);
      push(2, request(BK_OP_READ, line, 0, 256));
      push(BK_PORTS + 2, request(BK_OP_READ, line | 2, 64, 64));
      wait_idle(wd_bound);

      // victim_snooped_empty: the other agent reads the only dirty sector of a victim
      line = BASE_LINE + 50 + round;
      push(0, request(BK_OP_WRITE, line, 64, 64));
      wait_idle(wd_bound);
      for (int k = 1; k <= CFG.ways; k++) push(0, request(BK_OP_READ, line + k * CFG.sets, 0, 64));
      wait_cycles(longint'(round) * 3);
      push(BK_PORTS, request(BK_OP_READ, line, 64, 64));
      wait_idle(wd_bound);
    end
  endtask

  task automatic test_mshr_full();
    eng_cfg_t config_new;
    host_rt = 400;
    config_new = traffic();
    config_new.read_pct = 60;
    config_new.write_pct = 30;
    config_new.fp_pct = 5;
    config_new.int_pct = 5;
    config_new.full_line_pct = 0;
    config_new.random_len_pct = 10;
    config_new.lines = 4 * LINES;
    config_new.hot_lines = 32;
    config_new.hot_pct = 30;
    config_new.max_outstanding = 64;
    config_new.valid_gap_pct = 0;
    config_new.rsp_stall_pct = 5;
    test_random(0, BK_PORTS - 1, config_new);
  endtask

  // a younger read of a sector behind a parked write must return the write's data
  task automatic test_dr1();
    eng_cfg_t config_new;
    for (int i = 0; i < 32; i++) begin
      int line;
      line = BASE_LINE + 2 * i + 1;
      push(0, request(BK_OP_READ, line, 64 * (i % 4), 64));
      push(0, request(BK_OP_WRITE, line, 64 * (i % 4), 64));
      push(0, request(BK_OP_READ, line, 64 * (i % 4), 64));
    end
    wait_idle(wd_bound);

    for (int i = 0; i < 16; i++) begin
      push(0, request(BK_OP_READ, BASE_LINE + 1000 + i, 0, 64));
      push(BK_PORTS, request(BK_OP_READ, BASE_LINE + 1000 + i, 0, 64));
    end
    wait_idle(wd_bound);
    config_new = traffic();
    config_new.read_pct = 100;
    config_new.full_line_pct = 0;
    config_new.random_len_pct = 0;
    config_new.base_line = BASE_LINE + 100_000;
    config_new.lines = 1_000_000;
    config_new.hot_lines = 0;
    config_new.max_outstanding = 64;
    config_new.valid_gap_pct = 0;
    config_new.rsp_stall_pct = 0;
    set_traffic(1, 3, ENG_RANDOM, config_new);
    wait_cycles(400);
    for (int i = 0; i < 16; i++) begin
      push(0, request(BK_OP_WRITE, BASE_LINE + 1000 + i, 0, 64));
      push(0, request(BK_OP_READ, BASE_LINE + 1000 + i, 0, 64));
    end
    wait_port(0, wd_bound);
    stop_traffic();
    wait_idle(wd_bound);
  endtask

  // same-sector sequences from one port: each read must see every older write of its port
  task automatic test_order_port();
    for (int round = 0; round < 16; round++) begin
      int line;
      line = BASE_LINE + 3 * round + (round % 2) * 5000;
      for (int k = 0; k < 6; k++) begin
        push(round % 4, request(BK_OP_WRITE, line, 16 * k + round % 16, 24));
        push(round % 4, request(BK_OP_READ, line, 0, 64));
        push(round % 4, request(BK_OP_ADD_INT32, line | 2, 4 * k, 8));
        push(round % 4, request(BK_OP_READ, line | 2, 0, 256));
      end
      for (int k = 0; k < 4; k++) push((round + 1) % 4, request(BK_OP_WRITE, line + 1, 64 * k, 64));
      push((round + 1) % 4, request(BK_OP_READ, line + 1, 0, 256));
      if (round % 4 == 3) wait_idle(wd_bound);
    end
    wait_idle(wd_bound);
  endtask

  // back-to-back adds and writes to one sector from one and from several ports
  task automatic test_dr2();
    for (int round = 0; round < 8; round++) begin
      int line;
      bk_eng_op_e add;
      line = BASE_LINE + 4 * round + ((round % 2 == 1) ? 2 : 0);
      add  = (round % 2 == 1) ? BK_OP_ADD_INT32 : BK_OP_ADD_FP32;
      push(0, request(BK_OP_WRITE, line, 0, 64));
      wait_idle(wd_bound);
      for (int k = 0; k < 12; k++) push(0, request(add, line, 0, 64));
      push(0, request(BK_OP_READ, line, 0, 64));
      wait_idle(wd_bound);
      for (int k = 0; k < 4; k++) begin
        push(0, request(BK_OP_WRITE, line, 16 * k, 16));
        push(0, request(add, line, 0, 64));
      end
      push(0, request(BK_OP_READ, line, 0, 64));
      wait_idle(wd_bound);
      for (int port = 0; port < BK_PORTS; port++)
      for (int k = 0; k < 4; k++) push(port, request(add, line, 0, 64));
      if (round >= 4) for (int k = 0; k < 6; k++) push(BK_PORTS + k % 2, request(add, line, 0, 64));
      wait_idle(wd_bound);
      push(1, request(BK_OP_READ, line, 0, 64));
      push(BK_PORTS, request(BK_OP_READ, line, 0, 64));
      wait_idle(wd_bound);
    end
  endtask

  // a snoop to a dirty victim between eviction and capture, swept over the arrival cycle
  task automatic test_dr3(input int rounds, input bit one_sector);
    for (int round = 0; round < rounds; round++) begin
      int line;
      line = BASE_LINE + 5 + (round % (CFG.sets - 8));
      push(0, one_sector ? request(BK_OP_WRITE, line, 64 * (round % 4), 64) : request(
           BK_OP_WRITE, line, 0, 256));
      wait_idle(wd_bound);
      for (int k = 1; k < CFG.ways; k++) push(0, request(BK_OP_READ, line + k * CFG.sets, 0, 64));
      wait_idle(wd_bound);
      push(0, request(BK_OP_READ, line + CFG.ways * CFG.sets, 0, 64));
      push(1, request(BK_OP_READ, line + (CFG.ways + 1) * CFG.sets, 0, 64));
      wait_cycles(longint'(round[3:0]));
      third_q.push_back('{op: THIRD_SNOOP_INV, line: line_of(line), mask: 4'hf, broadcast: 1'b1,
                        write: 1'b0});
      wait_idle(wd_bound);
      push(2, request(BK_OP_READ, line, 0, 256));
      wait_idle(wd_bound);
    end
  endtask

  // snoops and victim captures while four ports stream full lines
  task automatic test_dr7();
    eng_cfg_t config_new;
    longint   limit;
    for (int i = 0; i < 64; i++) push(i % 4, request(BK_OP_READ, BASE_LINE + i, 0, 256));
    wait_idle(wd_bound);
    config_new = traffic();
    config_new.read_pct = 100;
    config_new.full_line_pct = 100;
    config_new.lines = 48;
    config_new.hot_lines = 0;
    config_new.max_outstanding = 32;
    config_new.valid_gap_pct = 0;
    config_new.rsp_stall_pct = 0;
    set_traffic(0, 2, ENG_RANDOM, config_new);
    config_new.read_pct = 0;
    config_new.write_pct = 100;
    config_new.full_line_pct = 0;
    config_new.base_line = BASE_LINE + 7;
    config_new.stride = CFG.sets;
    config_new.lines = 3 * CFG.ways;
    set_traffic(3, 3, ENG_RANDOM, config_new);
    for (int a = 0; a < AGENTS; a++) snoop_lat_max[a] = 0;
    limit = cycle + run_cycles;
    while (cycle < limit && tb_errors < 20) begin
      wait_cycles(50);
      third_q.push_back('{op: THIRD_SNOOP_SHARED, line: line_of(BASE_LINE + 48 + $urandom_range(15)),
                        mask: 4'hf, broadcast: 1'b1, write: 1'b0});
      third_q.push_back('{op: THIRD_SNOOP_INV,
                        line: line_of(BASE_LINE + 7 + CFG.sets * $urandom_range(3 * CFG.ways)), mask: 4'hf,
                        broadcast: 1'b1, write: 1'b0});
    end
    stop_traffic();
    wait_idle(wd_bound);
    $display("snoop latency under streaming: at most %0d cycles", snoop_lat_max[0]);
    if (snoop_lat_max[0] > 64)
      tb_error($sformatf("snoop answered after %0d cycles under load", snoop_lat_max[0]));
  endtask

  task automatic test_dr9();
    eng_cfg_t config_new;
    config_new = traffic();
    config_new.read_pct = 20;
    config_new.write_pct = 40;
    config_new.fp_pct = 20;
    config_new.int_pct = 20;
    config_new.lines = 3 * LINES;
    config_new.hot_lines = 64;
    config_new.hot_pct = 60;
    config_new.valid_gap_pct = 0;
    config_new.max_outstanding = 32;
    test_random(0, 0, config_new);
  endtask

  // one port holds its responses while every port misses
  task automatic test_dr10();
    eng_cfg_t config_new;
    longint   others_before;
    longint   others_after;
    config_new = traffic();
    config_new.read_pct = 70;
    config_new.write_pct = 30;
    config_new.fp_pct = 0;
    config_new.int_pct = 0;
    config_new.base_line = BASE_LINE + 200_000;
    config_new.lines = 1_000_000;
    config_new.hot_lines = 0;
    config_new.max_outstanding = 40;
    config_new.valid_gap_pct = 0;
    config_new.rsp_stall_pct = 0;
    rsp_hold[0] = 1;
    set_traffic(0, BK_PORTS - 1, ENG_RANDOM, config_new);
    wait_cycles(1000);
    others_before = eng_completed[1] + eng_completed[2] + eng_completed[3];
    wait_cycles(4000);
    others_after = eng_completed[1] + eng_completed[2] + eng_completed[3];
    $display("while port 0 held its responses the other ports completed %0d requests",
             others_after - others_before);
    if (others_after - others_before < 200)
      tb_error("the other ports stalled while port 0 held its responses");
    rsp_hold[0] = 0;
    run_random(run_cycles);
  endtask

  task automatic test_reset_mid();
    eng_cfg_t config_new;
    config_new = traffic();
    for (int round = 0; round < 3; round++) begin
      set_traffic(0, ENGINES - 1, ENG_RANDOM, config_new);
      host_third_permille = 20;
      run_random(2000 + longint'($urandom_range(1000)));
      do_reset(5 + $urandom_range(20));
    end
    set_traffic(0, ENGINES - 1, ENG_RANDOM, config_new);
    run_random(3000);
  endtask

  task automatic test_first_access();
    logic [31:0] value;
    bit error;
    longint released;
    for (int round = 0; round < 2; round++) begin
      @(negedge clk);
      rst_n = 1'b0;
      bk_dpi_resync();
      for (int key = 0; key < ENGINES; key++) first_ready_cycle[key] = -1;
      push(0, request(BK_OP_READ, BASE_LINE + round, 0, 256));
      push(1, request(BK_OP_WRITE, BASE_LINE + 8 + round, 64, 64));
      push(BK_PORTS, request(BK_OP_READ, BASE_LINE + 8 + round, 0, 256));
      wait_cycles(10);
      @(negedge clk);
      rst_n = 1'b1;
      apb_q[0].push_back('{write: 1'b0, addr: 12'h008, data: '0});
      apb_q[0].push_back('{write: 1'b0, addr: 12'h000, data: '0});
      released = cycle;
      while (init_busy) @(posedge clk);
      wait_idle(wd_bound);
      for (int key = 0; key < ENGINES; key++) begin
        if (key != 0 && key != 1 && key != BK_PORTS) continue;
        if (eng_first_accept[key] != first_ready_cycle[key])
          tb_error($sformatf(
                   "engine %0d: first request accepted in cycle %0d, ready first high in %0d",
                   key,
                   eng_first_accept[key],
                   first_ready_cycle[key]
                   ));
        if (first_ready_cycle[key] - released > 261)
          tb_error(
              $sformatf(
              "engine %0d: ready first high %0d cycles after reset", key, first_ready_cycle[key] - released));
      end
      while (apb_result[0].size() < 2) @(posedge clk);
      begin
        apb_rsp_t status;
        apb_rsp_t ident;
        status = apb_result[0].pop_front();
        ident  = apb_result[0].pop_front();
        if (ident.data != BK_ID_VALUE || ident.error)
          tb_error($sformatf("ID read across initialization returned 0x%08h", ident.data));
        if (status.error || status.data[0])
          tb_error($sformatf("STATUS read during initialization returned 0x%08h", status.data));
      end
      apb(0, 0, 12'h008, '0, value, error);
      if (!value[0]) tb_error("STATUS.init_done clear after initialization");
    end
  endtask

  // every message the block must drop: recorded in ERR_STATUS with its address, counted, irq raised
  task automatic expect_error(input int code, input logic [47:0] addr, input logic [31:0] count_before,
                              input bit alternative_ok);
    logic [31:0] status;
    logic [31:0] low;
    logic [31:0] high;
    logic [31:0] count;
    bit error;
    wait_cycles(300);
    read_reg(0, 12'h050, status);
    read_reg(0, 12'h054, low);
    read_reg(0, 12'h058, high);
    read_reg(0, 12'h05c, count);
    if (!status[code] && !(alternative_ok && status[1]))
      tb_error($sformatf("ERR_STATUS 0x%08h after an injected error of code %0d", status, code));
    if ({high[15:0], low} != addr)
      tb_error($sformatf("ERR_ADDR 0x%012h after error %0d, expected 0x%012h", {high[15:0], low}, code, addr
               ));
    if (count == count_before) tb_error($sformatf("ERR_COUNT did not move after error %0d", code));
    if (!irq_level[0]) tb_error($sformatf("irq low after error %0d with the error interrupt enabled", code));
    apb(0, 1, 12'h050, status, low, error);
    apb(0, 1, 12'h064, 32'h1, low, error);
    read_reg(0, 12'h050, status);
    if (status != 0) tb_error($sformatf("ERR_STATUS 0x%08h after write-one-to-clear", status));
    wait_cycles(2);
    if (irq_level[0]) tb_error("irq still high after IRQ_STATUS was cleared");
  endtask

  task automatic test_unexpected();
    logic [31:0] count;
    logic [31:0] unused;
    bit error;
    longint errors;
    int line;
    apb(0, 1, 12'h060, 32'h1, unused, error);

    read_reg(0, 12'h05c, count);
    inject_q[0].push_back('{kind: INJECT_GRANT_IDLE, txn: 8'd100});
    expect_error(1, '0, count, 0);

    read_reg(0, 12'h05c, count);
    inject_q[0].push_back('{kind: INJECT_WB_ACK_IDLE, txn: 8'd77});
    expect_error(3, '0, count, 0);

    // a bad flit inside a grant for an idle id may be recorded either way
    read_reg(0, 12'h05c, count);
    inject_q[0].push_back('{kind: INJECT_BAD_FLIT, txn: 8'd90});
    expect_error(4, '0, count, 1);

    read_reg(0, 12'h05c, count);
    line = BASE_LINE + 77;
    inject_wrong_sector[0] = 1;
    push(0, request(BK_OP_READ, line, 0, 64));
    wait_idle(wd_bound);
    expect_error(2, {line_of(line), 8'h00}, count, 0);

    read_counter(0, 11, errors);
    read_reg(0, 12'h05c, count);
    if (errors != longint'(count)) tb_error($sformatf("error counter %0d, ERR_COUNT %0d", errors, count));
    test_random(0, ENGINES - 1, traffic());
  endtask

  // performance

  task automatic warm(input int lines);
    for (int i = 0; i < lines; i++) push(i % 4, request(BK_OP_READ, BASE_LINE + i, 0, 256));
    wait_idle(wd_bound + longint'(lines));
  endtask

  function automatic eng_cfg_t flat_out(input int base, input int lines, input int length);
    eng_cfg_t config_new;
    config_new = traffic();
    config_new.read_pct = 100;
    config_new.full_line_pct = (length == 256) ? 100 : 0;
    config_new.random_len_pct = 0;
    config_new.base_line = base;
    config_new.lines = lines;
    config_new.hot_lines = 0;
    config_new.max_outstanding = 64;
    config_new.valid_gap_pct = 0;
    config_new.rsp_stall_pct = 0;
    return config_new;
  endfunction

  task automatic test_perf_hits(input bit stream);
    longint accepted;
    longint beats;
    real rate;
    warm(LINES / 2);
    set_traffic(0, BK_PORTS - 1, ENG_RANDOM, flat_out(BASE_LINE, LINES / 2, stream ? 256 : 64));
    wait_cycles(200);
    accepted = 0;
    beats = 0;
    for (int port = 0; port < BK_PORTS; port++) begin
      accepted -= eng_completed[port];
      beats -= eng_beats[port];
    end
    wait_cycles(20000);
    for (int port = 0; port < BK_PORTS; port++) begin
      accepted += eng_completed[port];
      beats += eng_beats[port];
    end
    stop_traffic();
    if (stream) begin
      rate = real'(beats) / 20000.0;
      $display("full-line read hits: %0.3f sectors per cycle (target 3.4)", rate);
      if (rate < 3.4) tb_error("full-line streaming below 3.4 sectors per cycle");
    end else begin
      rate = real'(accepted) / 20000.0;
      $display("single-sector read hits: %0.3f requests per cycle (target 1.7)", rate);
      if (rate < 1.7) tb_error("random read hits below 1.7 requests per cycle");
    end
  endtask

  task automatic test_perf_latency();
    longint worst;
    warm(64);
    for (int port = 0; port < BK_PORTS; port++) eng_cfg[port].rsp_stall_pct = 0;
    worst = 0;
    for (int i = 0; i < 32; i++) begin
      push(i % 4, request(BK_OP_READ, BASE_LINE + i, 64 * (i % 4), 64));
      wait_idle(1000);
      wait_cycles(10);
      if (eng_last_lat_first[i%4] > worst) worst = eng_last_lat_first[i%4];
    end
    $display("read hit latency: %0d cycles from request handshake to first beat (target 5)", worst);
    if (worst > 5) tb_error("read hit latency above 5 cycles");
  endtask

  task automatic test_perf_miss(input bit stores);
    longint sectors;
    real rate;
    eng_cfg_t config_new;
    config_new = flat_out(BASE_LINE + 300_000, 4_000_000, 64);
    if (stores) begin
      config_new.read_pct  = 0;
      config_new.write_pct = 100;
    end
    set_traffic(0, BK_PORTS - 1, ENG_RANDOM, config_new);
    wait_cycles(1000);
    sectors = -host_bytes_in[0] / 64;
    wait_cycles(20000);
    sectors += host_bytes_in[0] / 64;
    stop_traffic();
    rate = real'(sectors) / 20000.0;
    if (stores) begin
      $display("single-sector host store misses: %0.3f sectors per cycle (reported, no target)", rate);
    end else begin
      $display("single-sector host misses at a %0d-cycle round trip: %0.3f sectors per cycle (target 0.45)",
               host_rt, rate);
      if (rate < 0.45) tb_error("host misses below 0.45 sectors per cycle");
    end
  endtask

  // full load is streaming on four ports, then streaming on three with the fourth missing on one bank
  task automatic test_perf_snoop(input bit loaded);
    longint   worst;
    eng_cfg_t config_new;
    warm(64);
    worst = 0;
    for (int phase = 0; phase < (loaded ? 2 : 1); phase++) begin
      if (loaded) begin
        set_traffic(0, BK_PORTS - 1, ENG_RANDOM, flat_out(BASE_LINE, 48, 256));
        if (phase == 1) begin
          config_new = flat_out(BASE_LINE + 400_000, 4_000_000, 64);
          config_new.full_line_pct = 0;
          config_new.random_len_pct = 0;
          // sector 0 only, so that every fill lands in bank 0
          config_new.fixed_sector = 0;
          set_traffic(BK_PORTS - 1, BK_PORTS - 1, ENG_RANDOM, config_new);
        end
        wait_cycles(500);
      end
      for (int a = 0; a < AGENTS; a++) snoop_lat_max[a] = 0;
      for (int i = 0; i < 16; i++) begin
        third_q.push_back('{op: THIRD_SNOOP_SHARED, line: line_of(BASE_LINE + 48 + i),
                          mask: 4'(1 << (i % 4)), broadcast: 1'b1, write: 1'b0});
        wait_cycles(100);
      end
      if (snoop_lat_max[0] > worst) worst = snoop_lat_max[0];
      stop_traffic();
      wait_idle(wd_bound);
    end
    $display("snoop to a clean sector, %s: at most %0d cycles (target %0d)", loaded ? "full load" : "idle",
             worst, loaded ? 64 : 24);
    if (worst > (loaded ? 64 : 24)) tb_error("snoop response latency above target");
  endtask

  // the cache is first filled with the workload's own dirty lines, so every later add evicts one
  task automatic test_perf_scatter();
    eng_cfg_t config_new;
    longint   stored;
    longint   inbound;
    longint   outbound;
    config_new = flat_out(BASE_LINE + 500_000, 4_000_000, 64);
    config_new.read_pct = 0;
    config_new.fp_pct = 100;
    set_traffic(0, BK_PORTS - 1, ENG_RANDOM, config_new);
    while (host_bytes_in[0] / 64 < 2 * LINES && tb_errors == 0) wait_cycles(100);
    stored = 0;
    for (int port = 0; port < BK_PORTS; port++) stored -= eng_completed[port];
    inbound  = -host_bytes_in[0];
    outbound = -host_bytes_out[0];
    wait_cycles(20000);
    for (int port = 0; port < BK_PORTS; port++) stored += eng_completed[port];
    inbound += host_bytes_in[0];
    outbound += host_bytes_out[0];
    stop_traffic();
    if (stored == 0) stored = 1;
    $display(
        "scatter-add, %0d sectors: %0.1f bytes in, %0.1f out, %0.1f total per sector (limit 70.4 each way)",
        stored, real'(inbound) / real'(stored), real'(outbound) / real'(stored),
        real'(inbound + outbound) / real'(stored));
    if (real'(inbound) / real'(stored) > 70.4 || real'(outbound) / real'(stored) > 70.4)
      tb_error("scatter-add moves more than 1.1 x 64 bytes per sector");
  endtask

  `include "bk_tb_tests_bias.svh"
  `include "bk_tb_tests_regs.svh"
  `include "bk_tb_tests_race.svh"
  `include "bk_tb_tests_progress.svh"
  `include "bk_tb_tests_cover.svh"
  `include "bk_tb_tests_bound.svh"
  `include "bk_tb_tests_evict.svh"
  `include "bk_tb_tests_edge.svh"
  `include "bk_tb_tests_order.svh"
`ifdef BK_TB_HOME
  `include "bk_home_tb_system.svh"
`endif

  // one method a test: Verilator inlines every task a process calls, and the tests inlined into the
  // selection below made one function too large to compile
  class test_list;
    static task smoke();
      test_smoke();
    endtask

    static task basic_rw();
      test_hit_miss();
    endtask

    static task share_xfer();
      test_sharing();
    endtask

    static task race_inv_rdown();
      test_race_snoop_own();
    endtask

    static task store_victim();
      test_victim_store(0);
    endtask

    static task victim_wait();
      test_victim_store(1);
    endtask

    static task race_upgrade();
      test_upgrade_race();
    endtask

    static task mshr_full();
      test_mshr_full();
    endtask

    static task host_cases();
      test_host_cases();
    endtask

    static task dr1_order();
      test_dr1();
    endtask

    static task order_port();
      test_order_port();
    endtask

    static task dr2_rmw();
      test_dr2();
    endtask

    static task dr3_snoop_capture();
      test_dr3(32, 0);
    endtask

    static task dr4_victim_taken();
      test_dr3(12, 1);
    endtask

    static task dr7_capture();
      test_dr7();
    endtask

    static task dr9_sdb_mix();
      test_dr9();
    endtask

    static task dr10_rsp_stall();
      test_dr10();
    endtask

    static task eng_err();
      eng_cfg_t config_new;
      config_new = traffic();
      config_new.error_pct = 10;
      test_random(0, ENGINES - 1, config_new);
    endtask

    static task grant_err();
      host_grant_err_pct  = (host_grant_err_pct == 0) ? 5 : host_grant_err_pct;
      host_third_permille = 10;
      test_random(0, ENGINES - 1, traffic());
    endtask

    static task reset_mid();
      test_reset_mid();
    endtask

    static task reset_first();
      test_first_access();
    endtask

    static task regs();
      test_registers();
    endtask

    static task maint_flush();
      test_maint(0);
    endtask

    static task maint_inval();
      test_maint(1);
    endtask

    static task counters();
      test_counters();
    endtask

    static task regs_header();
      test_regs_header();
    endtask

    static task reset_walk();
      test_reset_walk();
    endtask

    static task reset_flip();
      test_reset_flip();
    endtask

    static task apb_first();
      test_apb_first();
    endtask

    static task unexpected();
      test_unexpected();
    endtask

    static task rand_long();
      host_third_permille = (host_third_permille == 0) ? 10 : host_third_permille;
      test_random(0, ENGINES - 1, traffic());
    endtask

    static task rand_share();
      eng_cfg_t config_new;
      config_new = traffic();
      // four requests a port keep the unordered writes to one sector within what the reference model tracks
      config_new.lines = 48;
      config_new.hot_lines = 12;
      config_new.hot_pct = 70;
      config_new.max_outstanding = 4;
      host_third_lines = 48;
      config_new.write_pct = 30;
      config_new.read_pct = 40;
      host_third_permille = 40;
      test_random(0, ENGINES - 1, config_new);
    endtask

    static task rand_lines();
      eng_cfg_t config_new;
      config_new = traffic();
      config_new.full_line_pct = 40;
      config_new.random_len_pct = 40;
      config_new.lines = 4 * LINES;
      host_third_permille = 5;
      test_random(0, ENGINES - 1, config_new);
    endtask

    static task perf_rd_hit();
      test_perf_hits(0);
    endtask

    static task perf_stream();
      test_perf_hits(1);
    endtask

    static task perf_hit_latency();
      test_perf_latency();
    endtask

    static task perf_miss_host();
      test_perf_miss(0);
    endtask

    static task perf_store_miss();
      test_perf_miss(1);
    endtask

    static task perf_snoop_idle();
      test_perf_snoop(0);
    endtask

    static task perf_snoop_load();
      test_perf_snoop(1);
    endtask

    static task perf_scatter();
      test_perf_scatter();
    endtask

    static task flip_misses();
      test_flip_misses();
    endtask

    static task flip_host_wb();
      test_flip_host_wb();
    endtask

    static task flip_device_owner();
      test_flip_device_owner();
    endtask

    static task flip_device_data();
      test_flip_device_data();
    endtask

    static task flip_race();
      test_flip_race();
    endtask

    static task flip_refused();
      test_flip_refused();
    endtask

    static task bias_init();
      test_bias_init();
    endtask

    static task axi_err();
      test_axi_err();
    endtask

    static task perf_miss_dev();
      test_perf_miss_dev(0);
    endtask

    static task perf_store_miss_dev();
      test_perf_miss_dev(1);
    endtask

    static task rand_dev();
      test_rand_dev();
    endtask

    static task contention();
      test_contention();
    endtask

    static task pipe_cases();
      test_pipe_cases();
    endtask

    static task fp_ways();
      fp_test_ways();
    endtask

    static task fp_merge();
      fp_test_merge();
    endtask

    static task fp_replay();
      fp_test_replay();
    endtask

    static task cov_snoop_evict();
      test_cov_snoop_evict();
    endtask

    static task cov_flip_storm();
      test_cov_flip_storm();
    endtask

    static task cov_device_snoop();
      test_cov_device_snoop();
    endtask

    static task snoop_burst();
      test_snoop_burst(12);
    endtask

    static task store_holdback();
      test_store_holdback(8, 40);
    endtask

    static task merge_bound();
      test_merge_bound();
    endtask

    static task bound_throttle();
      test_bound_throttle();
    endtask

    static task error_fill_merge();
      test_error_fill_merge();
    endtask

    static task snoop_storm();
      test_snoop_storm(8);
    endtask

    static task snoop_dirty();
      test_snoop_dirty(32);
    endtask

    static task victim_offer_phase();
      test_victim_offer_phase();
    endtask

    static task victim_offer_random();
      test_victim_offer_random();
    endtask

    static task fill_count_dropped();
      test_fill_count_dropped();
    endtask

    static task error_count_burst();
      test_error_count_burst();
    endtask

    static task edge_evict_host();
      test_edge_evict(0);
    endtask

    static task edge_evict_device();
      test_edge_evict(1);
    endtask

    static task edge_snoop();
      test_edge_snoop(0);
    endtask

    static task edge_stream_snoop();
      test_edge_snoop(1);
    endtask

    static task edge_flip();
      test_edge_flip();
    endtask

    static task order_fill_sweep();
      test_order_fill_sweep(0, -8, 24);
    endtask

    static task order_hold_sweep();
      test_order_fill_sweep(1, -8, 24);
    endtask

    static task order_mshr_sweep();
      test_order_mshr_sweep(-2, 12);
    endtask

    static task order_ar_sweep();
      test_order_ar_sweep(-2, 24);
    endtask

    static task order_stream_sweep();
      test_order_stream_sweep(24);
    endtask

    static task order_flip_sweep();
      test_order_flip_sweep(-4, 56);
    endtask
  endclass

  // test selection

  initial begin
    longint seed;
    int value;
    // reset falls after time zero so that every asynchronous reset sees an edge
    rst_n = 1'b1;
    cycle = 0;
    clear_stats();
    #1 rst_n = 1'b0;
    for (int key = 0; key < ENGINES; key++) begin
      eng_mode[key] = ENG_IDLE;
      eng_cfg[key]  = traffic();
      rsp_hold[key] = 0;
    end
    if (!$value$plusargs("test=%s", test_name)) test_name = DEFAULT_TEST;
    if (!$value$plusargs("cycles=%d", run_cycles)) run_cycles = 20000;
    if ($value$plusargs("rt=%d", value)) host_rt = value;
    if ($value$plusargs("third=%d", value)) host_third_permille = value;
    if ($value$plusargs("grant_err=%d", value)) host_grant_err_pct = value;
    if ($value$plusargs("axi_err=%d", value)) mem_err_pct = value;
    if ($test$plusargs("axi_decerr")) mem_err_resp = 2'b11;
    if ($value$plusargs("split=%d", value)) host_split_pct = value;
    if ($value$plusargs("upgrade_data=%d", value)) host_upgrade_data_pct = value;
    if ($value$plusargs("model_limit=%d", value)) bk_dpi_set_limit(value);
    allow_saturation = $test$plusargs("allow_saturation");
    tb_trace = $test$plusargs("trace");
    host_third_base_line = BASE_LINE;
    host_third_lines = CFG.sets / 2;
    seed = longint'($urandom);
    if (bk_dpi_init(seed) == 0)
      tb_error("floating-point environment is not round-to-nearest without flush to zero");

    // serial worst case: all MSHR entries ahead of a request, each taking two host round trips because
    // the third agent may take a sector back once before its waiting request replays, with margin
    wd_bound = longint'(2 * CFG.mshrs + 44) * longint'(host_rt);

    $display("test %s, %0d cycles, round trip %0d, bound %0d", test_name, run_cycles, host_rt, wd_bound);
    do_reset(10);

    case (test_name)
      "smoke": test_list::smoke();
      "basic_rw": test_list::basic_rw();
      "share_xfer": test_list::share_xfer();
      "race_inv_rdown": test_list::race_inv_rdown();
      "store_victim": test_list::store_victim();
      "victim_wait": test_list::victim_wait();
      "race_upgrade": test_list::race_upgrade();
      "mshr_full": test_list::mshr_full();
      "host_cases": test_list::host_cases();
      "dr1_order": test_list::dr1_order();
      "order_port": test_list::order_port();
      "dr2_rmw": test_list::dr2_rmw();
      "dr3_snoop_capture": test_list::dr3_snoop_capture();
      "dr4_victim_taken": test_list::dr4_victim_taken();
      "dr7_capture": test_list::dr7_capture();
      "dr9_sdb_mix": test_list::dr9_sdb_mix();
      "dr10_rsp_stall": test_list::dr10_rsp_stall();
      "eng_err": test_list::eng_err();
      "grant_err": test_list::grant_err();
      "reset_mid": test_list::reset_mid();
      "reset_first": test_list::reset_first();
      "regs": test_list::regs();
      "maint_flush": test_list::maint_flush();
      "maint_inval": test_list::maint_inval();
      "counters": test_list::counters();
      "regs_header": test_list::regs_header();
      "reset_walk": test_list::reset_walk();
      "reset_flip": test_list::reset_flip();
      "apb_first": test_list::apb_first();
      "unexpected": test_list::unexpected();
      "rand_long": test_list::rand_long();
      "rand_share": test_list::rand_share();
      "rand_lines": test_list::rand_lines();
      "perf_rd_hit": test_list::perf_rd_hit();
      "perf_stream": test_list::perf_stream();
      "perf_hit_latency": test_list::perf_hit_latency();
      "perf_miss_host": test_list::perf_miss_host();
      "perf_store_miss": test_list::perf_store_miss();
      "perf_snoop_idle": test_list::perf_snoop_idle();
      "perf_snoop_load": test_list::perf_snoop_load();
      "perf_scatter": test_list::perf_scatter();
      "flip_misses": test_list::flip_misses();
      "flip_host_wb": test_list::flip_host_wb();
      "flip_device_owner": test_list::flip_device_owner();
      "flip_device_data": test_list::flip_device_data();
      "flip_race": test_list::flip_race();
      "flip_refused": test_list::flip_refused();
      "bias_init": test_list::bias_init();
      "axi_err": test_list::axi_err();
      "perf_miss_dev": test_list::perf_miss_dev();
      "perf_store_miss_dev": test_list::perf_store_miss_dev();
      "rand_dev": test_list::rand_dev();
      "contention": test_list::contention();
      "pipe_cases": test_list::pipe_cases();
      "fp_ways": test_list::fp_ways();
      "fp_merge": test_list::fp_merge();
      "fp_replay": test_list::fp_replay();
      "cov_snoop_evict": test_list::cov_snoop_evict();
      "cov_flip_storm": test_list::cov_flip_storm();
      "cov_device_snoop": test_list::cov_device_snoop();
      "snoop_burst": test_list::snoop_burst();
      "store_holdback": test_list::store_holdback();
      "merge_bound": test_list::merge_bound();
      "bound_throttle": test_list::bound_throttle();
      "error_fill_merge": test_list::error_fill_merge();
      "snoop_storm": test_list::snoop_storm();
      "snoop_dirty": test_list::snoop_dirty();
      "victim_offer_phase": test_list::victim_offer_phase();
      "victim_offer_random": test_list::victim_offer_random();
      "fill_count_dropped": test_list::fill_count_dropped();
      "error_count_burst": test_list::error_count_burst();
      "edge_evict_host": test_list::edge_evict_host();
      "edge_evict_device": test_list::edge_evict_device();
      "edge_snoop": test_list::edge_snoop();
      "edge_stream_snoop": test_list::edge_stream_snoop();
      "edge_flip": test_list::edge_flip();
      "order_fill_sweep": test_list::order_fill_sweep();
      "order_hold_sweep": test_list::order_hold_sweep();
      "order_mshr_sweep": test_list::order_mshr_sweep();
      "order_ar_sweep": test_list::order_ar_sweep();
      "order_stream_sweep": test_list::order_stream_sweep();
      "order_flip_sweep": test_list::order_flip_sweep();
`ifdef BK_TB_HOME
      "home_system": test_home_system();
`endif
      default: tb_error($sformatf("unknown test %s", test_name));
    endcase
    finish_test();
  end

  // progress, so that a run cut off by a time limit shows how far it got
  always @(posedge clk) begin
    if (cycle % 20000 == 0 && cycle > 0) begin
      longint accepted;
      longint completed;
      accepted  = 0;
      completed = 0;
      for (int key = 0; key < ENGINES; key++) begin
        accepted += eng_accepted[key];
        completed += eng_completed[key];
      end
      $display("[%0d] %0d requests accepted, %0d completed, host busy %0d (%0d waiting, %0d queued)", cycle,
               accepted, completed, host_busy, host_waiting, host_queued);
    end
  end

  // a run that hangs ends here with a failure
  initial begin
    longint limit;
    if (!$value$plusargs("timeout=%d", limit)) limit = 2_000_000;
    wait (cycle >= limit);
    tb_error($sformatf("test did not finish within %0d cycles", limit));
    report();
    $display("FAIL: timeout");
    $finish;
  end

endmodule
