  // dirty victims of full sets under a fast host, fills of dropped grants, and errors of one cycle

  localparam int EVICT_BASE = 32'h2000;

  // A block that stopped answering is not drained, because the final snoops would only add their own
  // time-outs behind the first failure.
  task automatic evict_stop_on_failure();
    if (tb_errors == 0) return;
    report();
    $display("FAIL: %0d errors", tb_errors);
    $finish;
  endtask

  // every port sends its directed requests back to back and takes every beat at once
  function automatic void evict_ports();
    for (int key = 0; key < ENGINES; key++) begin
      eng_mode[key] = ENG_DIRECTED;
      eng_cfg[key] = traffic();
      eng_cfg[key].max_outstanding = 64;
      eng_cfg[key].valid_gap_pct = 0;
      eng_cfg[key].rsp_stall_pct = 0;
    end
  endfunction

  // sectors of agent 0's requests of one opcode for a line since a trace position
  function automatic logic [3:0] evict_requested(input int from, input int line, input bk_hreq_op_e op);
    logic [3:0] mask;
    mask = '0;
    for (int i = from; i < host_req_trace.size(); i++)
    if (host_req_trace[i].agent == 0 && host_req_trace[i].op == op && host_req_trace[i].line == line_of(line))
      mask |= host_req_trace[i].mask;
    return mask;
  endfunction

  function automatic bit evict_any_written(input int from, input int lines[$]);
    foreach (lines[k]) if (evict_requested(from, lines[k], BK_HREQ_WRITEBACK) != 0) return 1;
    return 0;
  endfunction

  // a set whose ways all hold dirty lines must write one of them back for the next miss
  task automatic evict_expect_writeback(input int from, input int lines[$], input string what);
    longint start;
    start = cycle;
    while (!evict_any_written(from, lines) && cycle - start <= completion_bound()) @(posedge clk);
    if (!evict_any_written(from, lines))
      tb_error($sformatf("%s: no line of the set written back, though every way held a dirty line", what));
  endtask

  // Port 2 writes sector 1 of the first line, ports 0 to 2 then read (or write, when dirty is set)
  // sector 0 of the next lines of the set in turn, and port 3 reads sector 0 of the last line. Each
  // step starts gap cycles after the previous one has completed.
  task automatic evict_round(input int lines[$], input bit dirty, input int gap, output bit first_written);
    longint limit;
    int trace_from;
    int round_from;
    int last;
    logic [3:0] mask;
    string what;
    limit = completion_bound() + 100;
    what = $sformatf("set %0d, reply after %0d cycles, gap %0d", lines[0] % CFG.sets, host_rt, gap);
    round_from = host_req_trace.size();
    push(2, request(BK_OP_WRITE, lines[0], 64, 64));
    wait_port(2, limit);
    wait_cycles(longint'(gap));
    for (int k = 1; k < lines.size() - 1; k++) begin
      push((k - 1) % 3, request(dirty ? BK_OP_WRITE : BK_OP_READ, lines[k], 0, 64));
      wait_port((k - 1) % 3, limit);
      wait_cycles(longint'(gap));
    end
    last = lines[lines.size()-1];
    trace_from = host_req_trace.size();
    push(3, request(BK_OP_READ, last, 0, 64));
    wait_port(3, limit);
    if (tb_errors != 0) return;
    mask = evict_requested(trace_from, last, BK_HREQ_RD_SHARED);
    if (mask != 4'b0001)
      tb_error($sformatf("%s: read of new line 0x%010h sent read-shared for sectors %b", what, last, mask));
    if (dirty) begin
      int written[$];
      for (int k = 0; k < lines.size() - 1; k++) written.push_back(lines[k]);
      evict_expect_writeback(round_from, written, what);
    end
    first_written = evict_requested(round_from, lines[0], BK_HREQ_WRITEBACK) != 0;
  endtask

  // every set in turn, with the host's reply delay and the gap swept, first with clean neighbours of
  // the written line and then with every line of the set written
  task automatic evict_sweep(input string name, input int base);
    int round;
    int clean_rounds;
    int first_evicted;
    int stride;
    stride = ((CFG.ways + 1) * CFG.sets + 63) / 64 * 64;
    round = 0;
    clean_rounds = 0;
    first_evicted = 0;
    for (int pass = 0; pass < 2 && tb_errors == 0; pass++) begin
      for (int delay = 8; delay <= 14 && tb_errors == 0; delay++) begin
        for (int gap = 0; gap <= 5 && tb_errors == 0; gap++) begin
          int lines[$];
          int set;
          bit written;
          set = round % CFG.sets;
          lines.delete();
          for (int k = 0; k <= CFG.ways; k++) lines.push_back(base + stride * round + set + k * CFG.sets);
          host_rt = delay;
          evict_round(lines, pass == 1, gap, written);
          if (pass == 0) clean_rounds++;
          if (written && pass == 0) first_evicted++;
          round++;
        end
      end
    end
    host_rt = 200;
    $display("%s: %0d rounds, the written line left the set in %0d of %0d clean-neighbour rounds", name, round,
             first_evicted, clean_rounds);
    if (round != 84 && tb_errors == 0) tb_error($sformatf("%s: only %0d rounds ran", name, round));
  endtask

  // one set's lines stored in turn from two ports, then a new line of the set read
  task automatic evict_chain(input int first_key, input int second_key, input int first_line, input int skew,
                             input int gap);
    longint limit;
    limit = completion_bound() + 100;
    wait_cycles(longint'(skew));
    for (int k = 0; k <= CFG.ways; k++) begin
      int key;
      key = (k % 2 == 0) ? first_key : second_key;
      push(key, request(k == CFG.ways ? BK_OP_READ : BK_OP_WRITE, first_line + k * CFG.sets, k == 0 ? 64 : 0, 64));
      wait_port(key, limit);
      wait_cycles(longint'(gap));
    end
  endtask

  // chains on a set of each pipe at once, so that both pipes want a victim entry
  task automatic evict_pipes(input int base);
    int round;
    int stride;
    stride = ((CFG.ways + 1) * CFG.sets + 63) / 64 * 64;
    round = 0;
    for (int delay = 8; delay <= 14 && tb_errors == 0; delay++) begin
      for (int gap = 0; gap <= 5 && tb_errors == 0; gap++) begin
        int set;
        int skew;
        set = 2 * (round % (CFG.sets / 2));
        skew = round % 4;
        host_rt = delay;
        fork
          evict_chain(0, 1, base + stride * round + set, 0, gap);
          evict_chain(2, 3, base + stride * round + set + 1, skew, gap);
        join
        round++;
      end
    end
    host_rt = 200;
    $display("victim offer pipes: %0d rounds", round);
  endtask

  task automatic test_victim_offer_phase();
    if (CFG.ways != 4 || CFG.sets != 8) tb_error("victim offer phase: built for the reduced configuration");
    wd_bound = 2 * completion_bound();
    evict_ports();
    evict_sweep("victim offer phase", EVICT_BASE);
    if (tb_errors == 0) evict_pipes(EVICT_BASE + 32'h4000);
    evict_stop_on_failure();
  endtask

  // Random rounds of the reduced configuration: a random set, lines of it stored or read one at a time
  // from random ports with random gaps, the host's reply delay drawn anew for every step, and a last read
  // that must evict. Random stores and reads of six lines a set from every port follow, so that most
  // misses evict a dirty line while others are in flight.
  task automatic test_victim_offer_random();
    eng_cfg_t config_new;
    longint limit;
    longint step_limit;
    int rounds;
    if (CFG.ways != 4 || CFG.sets != 8) tb_error("victim offer random: built for the reduced configuration");
    wd_bound = 2 * completion_bound();
    step_limit = completion_bound() + 100;
    evict_ports();
    rounds = 0;
    limit = cycle + run_cycles / 2;
    while (cycle < limit && tb_errors == 0) begin
      int set;
      int steps;
      int base;
      set = $urandom_range(CFG.sets - 1);
      steps = $urandom_range(2 * CFG.ways, CFG.ways);
      base = EVICT_BASE + 128 * rounds;
      for (int k = 0; k <= steps && tb_errors == 0; k++) begin
        int key;
        int line;
        int sector;
        key = $urandom_range(BK_PORTS - 1);
        line = base + set + CFG.sets * (k == steps ? steps + 1 : $urandom_range(steps));
        sector = $urandom_range(3);
        host_rt = $urandom_range(16, 6);
        if (k < steps && rand_pct(70)) push(key, request(BK_OP_WRITE, line, 64 * sector, 64));
        else push(key, request(BK_OP_READ, line, 64 * sector, 64));
        wait_port(key, step_limit);
        wait_cycles(longint'($urandom_range(8)));
      end
      rounds++;
    end
    $display("victim offer random: %0d directed rounds", rounds);

    config_new = traffic();
    config_new.read_pct = 40;
    config_new.write_pct = 45;
    config_new.fp_pct = 0;
    config_new.int_pct = 15;
    config_new.full_line_pct = 15;
    config_new.random_len_pct = 15;
    config_new.base_line = EVICT_BASE + 128 * rounds;
    config_new.lines = 6 * CFG.sets;
    config_new.hot_lines = 0;
    config_new.max_outstanding = 4;
    config_new.valid_gap_pct = 30;
    config_new.rsp_stall_pct = 0;
    if (tb_errors == 0) set_traffic(0, BK_PORTS - 1, ENG_RANDOM, config_new);
    limit = cycle + run_cycles / 2;
    while (cycle < limit && tb_errors == 0) begin
      host_rt = $urandom_range(14, 8);
      wait_cycles(longint'($urandom_range(400, 100)));
    end
    stop_traffic();
    wait_idle(completion_bound() + 100);
    host_rt = 200;
    evict_stop_on_failure();
  endtask

  // ERR_STATUS, ERR_ADDR and ERR_COUNT as expected, then ERR_STATUS cleared
  task automatic fill_errors(input logic [31:0] codes, input longint addr, input longint count, input string what);
    logic [31:0] value;
    logic [31:0] low;
    logic [31:0] high;
    bit error;
    read_reg(0, REG_ERR_STATUS, value);
    if (value != codes) tb_error($sformatf("%s: ERR_STATUS 0x%03h, expected 0x%03h", what, value, codes));
    read_reg(0, REG_ERR_ADDR_LO, low);
    read_reg(0, REG_ERR_ADDR_HI, high);
    if (longint'({high[15:0], low}) != addr)
      tb_error($sformatf("%s: ERR_ADDR 0x%012h, expected 0x%012h", what, {high[15:0], low}, addr));
    read_reg(0, REG_ERR_COUNT, value);
    if (longint'(value) != count) tb_error($sformatf("%s: ERR_COUNT %0d, expected %0d", what, value, count));
    apb(0, 1, REG_ERR_STATUS, 32'h7fe, value, error);
  endtask

  // Port 0 reads one sector of a new line, and once the read has completed the host sends a grant
  // with data under its id. The block must drop it whole, record error 1 and count no fill. In the
  // last four rounds the host adds sectors the block did not ask for to the grant of a read, then of a
  // store, which must be dropped with one error 2 while the requested sector is installed and counted.
  task automatic test_fill_count_dropped();
    logic [3:0] masks[8];
    longint errors;
    evict_ports();
    masks  = '{4'b1110, 4'b1111, 4'b0111, 4'b1011, 4'b0010, 4'b1110, 4'b0100, 4'b1010};
    errors = 0;
    for (int round = 0; round < 8; round++) begin
      longint fills_before;
      longint fills;
      longint misses_before;
      longint misses;
      int line;
      int trace_from;
      int txn;
      bit extra;
      bit store;
      string what;
      extra = round >= 4;
      store = round >= 6;
      line = BASE_LINE + 256 + 8 * round;
      what = $sformatf("%s grant of sectors %b, line 0x%010h", store ? "store's" : extra ? "read's" : "idle",
                       masks[round], line);
      read_counter(0, 2, fills_before);
      read_counter(0, 1, misses_before);
      trace_from = host_req_trace.size();
      if (extra) grant_extra[0] = masks[round];
      push(0, request(store ? BK_OP_WRITE : BK_OP_READ, line, 0, 64));
      wait_idle(wd_bound);
      txn = -1;
      for (int i = trace_from; i < host_req_trace.size(); i++)
      if (host_req_trace[i].agent == 0 && host_req_trace[i].line == line_of(line) &&
          host_req_trace[i].op == (store ? BK_HREQ_RD_OWN : BK_HREQ_RD_SHARED))
        txn = int'(host_req_trace[i].txn);
      if (txn < 0) begin
        tb_error($sformatf("%s: no request seen for sector 0", what));
        break;
      end

      if (extra) begin
        errors++;
        fill_errors(32'h4, longint'(line) << 8, errors, what);
      end else begin
        inject_granted[0]  = masks[round];
        inject_datamask[0] = masks[round];
        inject_q[0].push_back('{kind: INJECT_GRANT_IDLE, txn: 8'(txn)});
        wait_cycles(200);
        inject_granted[0]  = 4'b0001;
        inject_datamask[0] = 4'b0000;
        errors++;
        fill_errors(32'h2, 0, errors, what);
      end
      read_counter(0, 2, fills);
      read_counter(0, 1, misses);
      if (fills != fills_before + 1 || misses != misses_before + 1)
        tb_error($sformatf("%s: host fills rose by %0d and misses by %0d for one sector installed", what,
                           fills - fills_before, misses - misses_before));

      // the dropped sectors are still invalid, so a whole-line read misses on the three others
      trace_from = host_req_trace.size();
      push(1, request(BK_OP_READ, line, 0, 256));
      wait_idle(wd_bound);
      if (evict_requested(trace_from, line, BK_HREQ_RD_SHARED) != 4'b1110)
        tb_error($sformatf("%s: whole-line read then requested sectors %b, expected 1110", what,
                           evict_requested(trace_from, line, BK_HREQ_RD_SHARED)));
      read_counter(0, 2, fills);
      if (fills != fills_before + 4)
        tb_error($sformatf("%s: host fills rose by %0d for four sectors installed", what, fills - fills_before));
    end
  endtask

  // cycles in which agent 0 took a write-back acknowledge
  longint evict_ack_cycles[$];

  always @(posedge clk)
    if (tb_top.host_rsp_valid[0] && tb_top.host_rsp_ready[0] && tb_top.host_rsp[0].op == BK_HRSP_WB_ACK)
      evict_ack_cycles.push_back(cycle);

  // Four dirty lines of a device-bias page are flushed with every write failing, and their four B
  // responses are released in four consecutive cycles T to T + 3. Write-back acknowledges for tracker
  // entries not in use arrive in consecutive cycles from T + offset. Every one of them is an error of
  // its own, so ERR_COUNT and the error counter must each rise by four plus the acknowledges.
  task automatic test_error_count_burst();
    localparam int PAGE = 40;
    int iteration;
    int order_seen[3];
    bias_enable_window(0);
    order_seen = '{default: 0};
    bias_flip(0, PAGE, 1);
    evict_ports();
    iteration = 0;
    for (int acks = 1; acks <= 4 && tb_errors < 10; acks++) begin
      for (int offset = -2; offset <= 4 && tb_errors < 10; offset++) begin
        longint count_before;
        longint counted_before;
        longint count_after;
        longint counted_after;
        longint release_at;
        longint start;
        int aw_from;
        int b_from;
        int free_ids[$];
        bit used[int];
        logic [31:0] status;
        string what;
        what = $sformatf("%0d acknowledges from T%s%0d", acks, offset < 0 ? "" : "+", offset);
        for (int k = 0; k < 4; k++) push(k, request(BK_OP_WRITE, bias_line(PAGE, 4 * (iteration % 4) + k), 0, 256));
        wait_idle(wd_bound);
        bias_error_count(0, count_before, counted_before);
        for (int k = 0; k < 4; k++) mem_fail_write[0].push_back(longint'(line_of(bias_line(PAGE, 4 * (iteration % 4) + k))));
        aw_from = mem_aw_trace[0].size();
        mem_b_release[0] = 64'h7fff_ffff_ffff_ffff;
        bias_walk_start(0, bias_line(PAGE, 4 * (iteration % 4)), bias_line(PAGE, 4 * (iteration % 4) + 3), 1);

        // all four write responses due and held
        start = cycle;
        while (mem_b_due[0] < 4 && cycle - start < 20000) @(posedge clk);
        if (mem_b_due[0] != 4 || mem_aw_trace[0].size() - aw_from != 4) begin
          tb_error($sformatf("%s: %0d writes seen and %0d responses due after the flush", what,
                             mem_aw_trace[0].size() - aw_from, mem_b_due[0]));
          mem_b_release[0] = 0;
          break;
        end
        for (int i = aw_from; i < mem_aw_trace[0].size(); i++) used[int'(mem_aw_trace[0][i].id)] = 1;
        for (int id = CFG.trackers - 1; id >= 0 && free_ids.size() < acks; id--)
          if (!used.exists(id)) free_ids.push_back(id);
        b_from = mem_b_trace[0].size();
        evict_ack_cycles.delete();
        release_at = cycle + 10;
        for (int i = 0; i < acks; i++)
          timed_ack_q[0].push_back('{txn: BK_TXN_W'(free_ids[i]), at: release_at + offset + i});
        mem_b_release[0] = release_at;

        bias_walk_wait(0);
        wait_cycles(50);
        mem_b_release[0] = 0;
        if (mem_fail_write[0].size() != 0) begin
          tb_error($sformatf("%s: %0d failing writes never issued", what, mem_fail_write[0].size()));
          mem_fail_write[0].delete();
        end
        bias_error_count(0, count_after, counted_after);
        if (count_after - count_before != 4 + acks || counted_after - counted_before != 4 + acks)
          tb_error($sformatf("%s: four write errors and %0d idle acknowledges moved ERR_COUNT by %0d and the error counter by %0d",
                             what, acks, count_after - count_before, counted_after - counted_before));
        bias_read(0, REG_ERR_STATUS, status);
        if (status != ((32'h1 << 3) | (32'h1 << 8)))
          tb_error($sformatf("%s: ERR_STATUS 0x%03h, expected 0x108", what, status));

        // the first error taken at the ports names ERR_ADDR, either one when they share a cycle
        if (mem_b_trace[0].size() - b_from != 4 || evict_ack_cycles.size() != acks) begin
          tb_error($sformatf("%s: %0d B responses and %0d acknowledges taken", what, mem_b_trace[0].size() - b_from,
                             evict_ack_cycles.size()));
        end else begin
          longint first_b;
          longint first_line;
          longint address;
          logic [31:0] low;
          logic [31:0] high;
          first_b = mem_b_trace[0][b_from].cycle;
          first_line = longint'(mem_b_trace[0][b_from].line) << 8;
          bias_read(0, REG_ERR_ADDR_LO, low);
          bias_read(0, REG_ERR_ADDR_HI, high);
          address = longint'({high[15:0], low});
          order_seen[evict_ack_cycles[0] < first_b ? 0 : evict_ack_cycles[0] > first_b ? 1 : 2]++;
          if (evict_ack_cycles[0] < first_b ? address != 0 :
              evict_ack_cycles[0] > first_b ? address != first_line : address != 0 && address != first_line)
            tb_error($sformatf("%s: ERR_ADDR 0x%012h, first acknowledge taken in cycle %0d, first B (line 0x%012h) in cycle %0d",
                               what, address, evict_ack_cycles[0], first_line, first_b));
        end
        bias_write(0, REG_ERR_STATUS, status);
        iteration++;
      end
    end
    $display("error count burst: %0d flushes, first error an acknowledge in %0d, a B in %0d, both in one cycle in %0d",
             iteration, order_seen[0], order_seen[1], order_seen[2]);
    if (iteration != 28 && tb_errors == 0) tb_error("error count burst: the sweep stopped early");
    bias_write(0, REG_IRQ_STATUS, 32'hf);
    bias_restore();
  endtask
