  // snoop bursts, replay hold-back, merges against a waiting miss, and throttled responses

  // outstanding snoops the host may have to one block, and the bound on each at full load
  localparam int SNOOP_BURST = 8;
  localparam int SNOOP_LOADED = 64;

  // snoops of agent 0 from the first cycle each is valid, and from its acceptance, to its response
  bit snoop_measure;
  bit snoop_waiting;
  bit snoop_response_open;
  longint snoop_valid_at[256];
  longint snoop_accept_at[256];
  bit snoop_open[256];
  bit snoop_counted[256];
  longint snoop_checks;
  longint snoop_answered;
  longint snoop_worst_valid;
  longint snoop_worst_accept;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snoop_waiting = 0;
      snoop_response_open = 0;
      for (int id = 0; id < 256; id++) snoop_open[id] = 0;
    end else begin
      bk_snp_t snoop;
      bk_srsp_flit_t flit;
      snoop = tb_top.host_snp[0];
      flit  = tb_top.host_srsp[0];
      if (tb_top.host_snp_valid[0] && !snoop_waiting) begin
        snoop_valid_at[snoop.id] = cycle;
        snoop_waiting = 1;
      end
      if (tb_top.host_snp_valid[0] && tb_top.host_snp_ready[0]) begin
        snoop_accept_at[snoop.id] = cycle;
        snoop_open[snoop.id] = 1;
        snoop_counted[snoop.id] = snoop_measure;
        snoop_waiting = 0;
      end
      // the host takes every snoop-response flit at once, so the handshake is the first valid cycle
      if (tb_top.host_srsp_valid[0] && tb_top.host_srsp_ready[0]) begin
        if (!snoop_response_open && flit.op == BK_SRSP_SNOOP && snoop_open[flit.id]) begin
          snoop_open[flit.id] = 0;
          if (snoop_counted[flit.id]) begin
            longint from_valid;
            longint from_accept;
            from_valid  = cycle - snoop_valid_at[flit.id];
            from_accept = cycle - snoop_accept_at[flit.id];
            snoop_checks++;
            snoop_answered++;
            if (from_valid > snoop_worst_valid) snoop_worst_valid = from_valid;
            if (from_accept > snoop_worst_accept) snoop_worst_accept = from_accept;
            if (from_valid > SNOOP_LOADED || from_accept > SNOOP_LOADED)
              tb_error($sformatf(
                       "snoop %0d to line 0x%010h answered %0d cycles after it was valid, %0d after acceptance",
                       flit.id,
                       tb_top.u_host.snoop_out[0][flit.id].line,
                       from_valid,
                       from_accept
                       ));
          end
        end
        snoop_response_open = !flit.last;
      end
    end
  end

  // lines of pipe 0 (line bit 0 clear) held clean by the block and snooped in bursts, apart from the
  // lines that the four ports stream
  localparam int BURST_LINES = 16;
  localparam int BURST_BASE = BASE_LINE + 64;
  localparam int BURST_STREAM_LINES = 48;

  function automatic int burst_line(input int index);
    return BURST_BASE + 2 * index;
  endfunction

  // Eight snoops leave the host in eight consecutive cycles, each to one clean sector of its own line.
  // A burst puts every snoop in one bank, or spreads them over the four, and alternates the two kinds.
  // Invalidated sectors are read back between rounds with the streams stopped.
  task automatic test_snoop_burst(input int rounds);
    bit valid_sector[BURST_LINES][4];
    int next_line;
    int bursts;
    snoop_checks = 0;
    snoop_worst_valid = 0;
    snoop_worst_accept = 0;
    bursts = 0;
    next_line = 0;
    warm(BURST_STREAM_LINES);
    for (int round = 0; round < rounds && tb_errors < 20; round++) begin
      stop_traffic();
      wait_idle(wd_bound);
      for (int k = 0; k < BURST_LINES; k++) begin
        push(k % BK_PORTS, request(BK_OP_READ, burst_line(k), 0, 256));
        for (int s = 0; s < 4; s++) valid_sector[k][s] = 1;
      end
      wait_idle(wd_bound);
      set_traffic(0, BK_PORTS - 1, ENG_RANDOM, flat_out(BASE_LINE, BURST_STREAM_LINES, 256));
      wait_cycles(300);

      for (int burst = 0; burst < 8; burst++) begin
        bit invalidate;
        bit used[BURST_LINES];
        int pattern;
        third_req_t snoops[$];
        invalidate = (burst % 2) == 1;
        pattern = (round + burst) % 5;
        used = '{default: 0};
        for (int i = 0; i < SNOOP_BURST; i++) begin
          int sector;
          int pick;
          sector = (pattern < 4) ? pattern : i % 4;
          pick = -1;
          for (int k = 0; k < BURST_LINES && pick < 0; k++) begin
            int line_index;
            line_index = (next_line + k) % BURST_LINES;
            if (!used[line_index] && valid_sector[line_index][sector]) pick = line_index;
          end
          // the bank runs out of valid sectors late in a round, so any other clean sector is taken
          for (int k = 0; k < 4 * BURST_LINES && pick < 0; k++) begin
            int line_index;
            line_index = (next_line + k) % BURST_LINES;
            sector = (sector + 1) % 4;
            if (!used[line_index] && valid_sector[line_index][sector]) pick = line_index;
          end
          if (pick < 0) break;
          next_line = (pick + 1) % BURST_LINES;
          used[pick] = 1;
          if (invalidate) valid_sector[pick][sector] = 0;
          snoops.push_back('{op: invalidate ? THIRD_SNOOP_INV : THIRD_SNOOP_SHARED,
                           line: line_of(burst_line(pick)), mask: 4'(1 << sector), broadcast: 1'b1,
                           write: 1'b0});
        end
        if (snoops.size() != SNOOP_BURST) begin
          tb_error($sformatf("snoop burst %0d: only %0d clean sectors left", bursts, snoops.size()));
          break;
        end

        snoop_answered = 0;
        snoop_measure = 1;
        foreach (snoops[i]) third_q.push_back(snoops[i]);
        for (int wait_count = 0; wait_count < 1000 && snoop_answered < SNOOP_BURST; wait_count++)
          @(posedge clk);
        snoop_measure = 0;
        if (snoop_answered != SNOOP_BURST)
          tb_error($sformatf("snoop burst %0d: %0d of %0d snoops answered", bursts, snoop_answered,
                             SNOOP_BURST));
        bursts++;
        wait_cycles(longint'($urandom_range(80, 20)));
      end
    end
    stop_traffic();
    wait_idle(wd_bound);
    $display("snoop bursts: %0d bursts of %0d, %0d snoops checked, at most %0d cycles from valid, %0d from acceptance (bound %0d)",
             bursts, SNOOP_BURST, snoop_checks, snoop_worst_valid, snoop_worst_accept, SNOOP_LOADED);
    if (snoop_checks != longint'(bursts) * SNOOP_BURST || snoop_checks == 0)
      tb_error($sformatf("snoop bursts: %0d snoops checked for %0d bursts", snoop_checks, bursts));
  endtask
