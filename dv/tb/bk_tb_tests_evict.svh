  // dirty victims of full sets under a fast host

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

  task automatic test_victim_offer_phase();
    if (CFG.ways != 4 || CFG.sets != 8) tb_error("victim offer phase: built for the reduced configuration");
    wd_bound = 2 * completion_bound();
    evict_ports();
    evict_sweep("victim offer phase", EVICT_BASE);
    evict_stop_on_failure();
  endtask
