  // completion latency

  longint latency_worst;
  string latency_worst_what;
  longint latency_requests;
  longint latency_over;
  int latency_rt;

  // the specification's completion bound, at the largest round trip the test has used
  function automatic longint completion_bound();
    int entry_lives;
    int grants;
    int competitors;
    entry_lives = (2 * BK_PORTS * CFG.wait_depth + CFG.mshrs - 1) / CFG.mshrs;
    grants = entry_lives + CFG.wait_depth + 2;
    competitors = AGENTS + 1;
    return longint'(grants) * longint'(competitors) * longint'(latency_rt) + 1000;
  endfunction

  function automatic void latency_done(input int key, input bk_eng_req_t head, input longint latency);
    latency_requests++;
    if (latency > latency_worst) begin
      latency_worst = latency;
      latency_worst_what = $sformatf("engine %0d.%0d id %0d opcode %0d addr 0x%012h len %0d", key / BK_PORTS,
                                     key % BK_PORTS, head.id, head.opcode, head.addr, head.len);
    end
    if (latency > completion_bound()) begin
      latency_over++;
      tb_error($sformatf("engine %0d.%0d id %0d: addr 0x%012h len %0d completed after %0d cycles, bound %0d",
                         key / BK_PORTS, key % BK_PORTS, head.id, head.addr, head.len, latency,
                         completion_bound()));
    end
  endfunction

  function automatic void latency_report();
    $display("request latency: %0d requests, worst %0d cycles (%s), bound %0d, %0d past it", latency_requests,
             latency_worst, latency_worst_what, completion_bound(), latency_over);
  endfunction

  /* verilator lint_off BLKSEQ */
  always @(posedge clk) if (host_rt > latency_rt) latency_rt = host_rt;
  /* verilator lint_on BLKSEQ */

  // cycles are counted from the first flit's handshake to the beat with last, less the cycles in which
  // the engine held its response ready low
  for (genvar inst = 0; inst < AGENTS; inst++) begin : g_latency
    for (genvar port = 0; port < BK_PORTS; port++) begin : g_port
      bk_eng_req_t head[64];
      longint started[64];
      longint held_then[64];
      bit open[64];
      longint held;
      int flits_left;

      /* verilator lint_off BLKSEQ */
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          held = 0;
          flits_left = 0;
          for (int id = 0; id < 64; id++) open[id] = 0;
        end else begin
          bk_eng_req_t flit;
          bk_eng_rsp_t beat;
          tb_req_t shape;
          if (tb_top.g_inst[inst].eng_req_valid[port] && tb_top.g_inst[inst].eng_req_ready[port]) begin
            flit = tb_top.g_inst[inst].eng_req[port];
            if (flits_left == 0) begin
              shape = '0;
              shape.opcode = flit.opcode;
              shape.addr = flit.addr;
              shape.len = flit.len;
              flits_left = request_flits(shape);
              head[flit.id] = flit;
              started[flit.id] = cycle;
              held_then[flit.id] = held;
              open[flit.id] = 1;
            end
            flits_left--;
          end
          if (tb_top.g_inst[inst].eng_rsp_valid[port] && tb_top.g_inst[inst].eng_rsp_ready[port]) begin
            beat = tb_top.g_inst[inst].eng_rsp[port];
            if (beat.last && open[beat.id]) begin
              open[beat.id] = 0;
              latency_done(inst * BK_PORTS + port, head[beat.id],
                           cycle - started[beat.id] - (held - held_then[beat.id]));
            end
          end
          if (!tb_top.g_inst[inst].eng_rsp_ready[port]) held++;
        end
      end
      /* verilator lint_on BLKSEQ */
    end
  end

  // both instances and the third agent write and add whole lines of four hot lines while the host snoops
  task automatic test_contention();
    eng_cfg_t config_new;
    longint limit;
    config_new = traffic();
    config_new.read_pct = 30;
    config_new.write_pct = 30;
    config_new.fp_pct = 20;
    config_new.int_pct = 20;
    config_new.full_line_pct = 100;
    config_new.random_len_pct = 0;
    config_new.base_line = BASE_LINE + 700;
    config_new.lines = 4;
    config_new.hot_lines = 0;
    // one request a port keeps the unordered stores to a sector within what the reference model tracks
    config_new.max_outstanding = 1;
    config_new.valid_gap_pct = 10;
    config_new.rsp_stall_pct = 10;
    host_third_base_line = config_new.base_line;
    host_third_lines = 4;
    host_third_permille = 20;
    tb_top.u_host.third_add_pct = 50;
    set_traffic(0, ENGINES - 1, ENG_RANDOM, config_new);

    limit = cycle + run_cycles;
    while (cycle < limit && tb_errors < 20) begin
      wait_cycles(longint'($urandom_range(96, 32)));
      third_q.push_back('{op: rand_pct(50) ? THIRD_SNOOP_INV : THIRD_SNOOP_SHARED,
                        line: line_of(config_new.base_line + int'($urandom_range(3))),
                        mask: 4'($urandom_range(14) + 1), broadcast: 1'b1, write: 1'b0});
    end
    stop_traffic();
    wait_idle(4 * wd_bound);
    $display("contention at a %0d-cycle round trip: worst request latency %0d cycles, bound %0d", host_rt,
             latency_worst, completion_bound());
    if (latency_worst > completion_bound()) tb_error("a request under contention completed past the bound");
  endtask
