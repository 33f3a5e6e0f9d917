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
  // lines whose snoops are left out of the bound, because they return data
  bit snoop_uncounted[logic [BK_LINE_W-1:0]];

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
        snoop_counted[snoop.id] = snoop_measure && !snoop_uncounted.exists(snoop.line);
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
          for (int other = 1; other < 4 && pick < 0; other++) begin
            for (int k = 0; k < BURST_LINES && pick < 0; k++) begin
              int line_index;
              line_index = (next_line + k) % BURST_LINES;
              if (!used[line_index] && valid_sector[line_index][(sector + other) % 4]) pick = line_index;
            end
            if (pick >= 0) sector = (sector + other) % 4;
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

  // Port 0 owns every sector of a fresh line of pipe 0 but one, misses on that one and queues a write
  // and a read of it behind the miss, so that the write replays after the fill. Port 2 streams
  // whole-line writes to the same line, which also wait for the fill, so the sector is written in the
  // last or the second slot of each store. From an offset after port 0's miss that is swept one cycle a
  // round across the fill and the replays, port 1 streams whole-line writes to the line as well. In the
  // first pass ports 1 and 3 also stream whole-line reads of other lines of pipe 0, so that the banks
  // are booked and a refused replay claims its slots. In the second pass port 3 streams writes to the
  // line instead. The cycle in which a replay's claim starts to hold stores of other ports back cannot
  // be seen at the ports, so each sweep spans the window from before the grant to well after the
  // replays. Every round must end within the completion bound, and the reference model checks that
  // port 0's read returns its write's data or a later one.
  localparam int HOLD_BASE = BASE_LINE + 40_000;
  localparam int HOLD_READ_LINES = 32;

  // a store of the sectors in mask, in as many requests as the mask has runs
  function automatic void hold_write(input int key, input int line, input logic [3:0] mask);
    int first;
    first = -1;
    for (int s = 0; s <= 4; s++) begin
      if (s < 4 && mask[s]) begin
        if (first < 0) first = s;
      end else if (first >= 0) begin
        push(key, request(BK_OP_WRITE, line, 64 * first, 64 * (s - first)));
        first = -1;
      end
    end
  endfunction

  // a port's queue of directed whole-line reads of the read lines, kept a few deep, each read
  // followed by a whole-line write when a line is given
  int hold_next_read;

  function automatic void hold_reads(input int key, input int store_line);
    while (dir_q[key].size() < 4) begin
      hold_next_read = (hold_next_read + 5) % HOLD_READ_LINES;
      push(key, request(BK_OP_READ, HOLD_BASE + 2 * hold_next_read, 0, 256));
      if (store_line != 0) push(key, request(BK_OP_WRITE, store_line, 0, 256));
    end
  endfunction

  // two whole-line writes of a port open at a time
  function automatic void hold_stores(input int key, input int store_line);
    if (dir_q[key].size() + eng_outstanding[key] < 2) push(key, request(BK_OP_WRITE, store_line, 0, 256));
  endfunction

  task automatic test_store_holdback(input int lead, input int trail);
    eng_cfg_t config_new;
    int fresh;
    longint rounds;
    longint checks;
    longint worst;
    int worst_offset;
    int worst_sector;
    longint claims_before;
    longint parks_before;
    fresh = 0;
    rounds = 0;
    checks = 0;
    worst = 0;
    worst_offset = 0;
    worst_sector = 0;
    host_rt = 60;
    host_split_pct = 0;
    for (int k = 0; k < HOLD_READ_LINES; k++) push(k % BK_PORTS, request(BK_OP_READ, HOLD_BASE + 2 * k, 0, 256));
    wait_idle(wd_bound);
    for (int key = 0; key < BK_PORTS; key++) case_quiet_port(key);
    claims_before = fp_claims;
    parks_before = fp_parks[0][BK_WAIT_SECTOR];

    for (int pass = 0; pass < 4; pass++) begin
      bit reads;
      int sector;
      reads  = pass < 2;
      sector = (pass % 2 == 0) ? 3 : 1;
      for (int offset = host_rt - lead; offset <= host_rt + trail && tb_errors < 20; offset++) begin
        int line;
        longint start;
        fresh++;
        line = HOLD_BASE + 1000 + 2 * fresh;
        hold_write(0, line, ~(4'(1) << sector));
        wait_port(0, completion_bound());

        start = cycle;
        push(0, request(BK_OP_READ, line, 64 * sector, 64));
        push(0, request(BK_OP_WRITE, line, 64 * sector, 64));
        push(0, request(BK_OP_READ, line, 64 * sector, 64));
        config_new = flat_out(line, 1, 256);
        config_new.read_pct = 0;
        config_new.write_pct = 100;
        config_new.max_outstanding = 2;
        set_traffic(2, 2, ENG_RANDOM, config_new);
        if (!reads) set_traffic(3, 3, ENG_RANDOM, config_new);
        for (int wait_count = 0; wait_count < offset; wait_count++) begin
          if (reads) begin
            hold_reads(1, 0);
            hold_reads(3, 0);
          end
          @(posedge clk);
        end
        while ((dir_q[0].size() != 0 || eng_outstanding[0] != 0) && cycle - start <= completion_bound()) begin
          if (reads) begin
            hold_reads(1, line);
            hold_reads(3, 0);
          end else begin
            hold_stores(1, line);
          end
          @(posedge clk);
        end
        rounds++;
        if (dir_q[0].size() != 0 || eng_outstanding[0] != 0)
          tb_error($sformatf("store hold-back, pass %0d, sector %0d, offset %0d: port 0 not done after %0d cycles",
                             pass, sector, offset, completion_bound()));
        else checks++;
        if (cycle - start > worst) begin
          worst = cycle - start;
          worst_offset = offset;
          worst_sector = sector;
        end
        eng_mode[2] = ENG_IDLE;
        if (!reads) eng_mode[3] = ENG_IDLE;
        dir_q[1].delete();
        dir_q[3].delete();
        case_quiet_port(3);
        wait_port(0, completion_bound());
        wait_port(1, completion_bound());
        wait_port(2, completion_bound());
        wait_port(3, completion_bound());
      end
    end
    stop_traffic();
    wait_idle(wd_bound);
    $display("store hold-back: %0d rounds, %0d within the bound, worst %0d cycles (sector %0d, offset %0d), bound %0d",
             rounds, checks, worst, worst_sector, worst_offset, completion_bound());
    $display("store hold-back: %0d cycles with a replay holding a claim, %0d parks of port 0 on a pending sector",
             fp_claims - claims_before, fp_parks[0][BK_WAIT_SECTOR] - parks_before);
    if (checks == 0) tb_error("store hold-back: no round checked");
    if (fp_claims == claims_before) tb_error("store hold-back: pattern not built, no replay held a claim");
    if (fp_parks[0][BK_WAIT_SECTOR] == parks_before)
      tb_error("store hold-back: pattern not built, port 0 never parked on a pending sector");
  endtask

  // Each sector of eight lines, one line a set of BK_CFG_SMALL and so one line an MSHR entry, runs a
  // chain of its own: a read of ports 1 to 3 misses, a snoop-invalidate follows it at the host and takes
  // the sector away right after the acknowledge, and the next read is sent when the snoop is answered.
  // The four chains of a line are started a quarter of a round trip apart, so that some sector of every
  // line is always pending and each new read merges into the line's active entry. Port 0 reads fresh
  // lines, each of which needs a free entry, and every one of its requests must complete within the
  // completion bound.
  localparam int MERGE_BASE = BASE_LINE + 60_000;
  localparam int MERGE_SNOOP_DELAY = 20;
  localparam int MERGE_CHAINS = 4 * 8;

  longint merge_answered[MERGE_CHAINS];

  // snoop responses of agent 0 for each sector of the eight lines
  logic [BK_LINE_W-1:0] merge_snoop_line[256];
  logic [3:0] merge_snoop_mask[256];
  bit merge_response_open;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merge_response_open = 0;
      for (int chain = 0; chain < MERGE_CHAINS; chain++) merge_answered[chain] = 0;
    end else begin
      bk_snp_t snoop;
      bk_srsp_flit_t flit;
      snoop = tb_top.host_snp[0];
      flit  = tb_top.host_srsp[0];
      if (tb_top.host_snp_valid[0] && tb_top.host_snp_ready[0]) begin
        merge_snoop_line[snoop.id] = snoop.line;
        merge_snoop_mask[snoop.id] = snoop.mask;
      end
      if (tb_top.host_srsp_valid[0] && tb_top.host_srsp_ready[0]) begin
        if (!merge_response_open && flit.op == BK_SRSP_SNOOP) begin
          longint index;
          index = longint'(merge_snoop_line[flit.id]) - longint'(MERGE_BASE);
          if (index >= 0 && index < 8)
            for (int s = 0; s < 4; s++) if (merge_snoop_mask[flit.id][s]) merge_answered[4*index+s]++;
        end
        merge_response_open = !flit.last;
      end
    end
  end

  task automatic test_merge_bound();
    localparam int CHAIN_START = 0;
    localparam int CHAIN_READ = 1;
    localparam int CHAIN_SNOOP = 2;
    eng_cfg_t config_new;
    int state[MERGE_CHAINS];
    longint due[MERGE_CHAINS];
    longint seen[MERGE_CHAINS];
    longint reads;
    longint limit;
    longint port0_start;
    longint checked_before;
    longint over_before;
    bit running;
    if (CFG.mshrs != 8) tb_error("merge bound: built for eight MSHR entries, the bench has another configuration");
    for (int chain = 0; chain < MERGE_CHAINS; chain++) begin
      state[chain] = CHAIN_START;
      due[chain] = cycle + longint'(7 * (chain / 4) + (chain % 4) * (host_rt / 4));
    end
    for (int key = 1; key < BK_PORTS; key++) case_quiet_port(key);
    reads = 0;
    port0_start = cycle + 1000;
    limit = port0_start + run_cycles;
    running = 1;
    while (running || !engines_idle()) begin
      @(posedge clk);
      if (running && cycle == port0_start) begin
        config_new = fp_set_traffic(MERGE_BASE + 100_000, 1, 1_000_000);
        config_new.max_outstanding = 2;
        set_traffic(0, 0, ENG_RANDOM, config_new);
        checked_before = eng_bound_checks[0];
        over_before = eng_bound_over[0];
      end
      if (running && (cycle >= limit || tb_errors >= 20)) begin
        running = 0;
        stop_traffic();
      end
      if (cycle - limit > 4 * wd_bound) begin
        tb_error("merge bound: requests still open long after the chains stopped");
        break;
      end
      if (!running) continue;
      for (int chain = 0; chain < MERGE_CHAINS; chain++) begin
        int line;
        int sector;
        line = MERGE_BASE + chain / 4;
        sector = chain % 4;
        case (state[chain])
          CHAIN_START, CHAIN_SNOOP: begin
            int key;
            key = 1 + (chain + chain / 4) % 3;
            // a read held in the block lets its snoop find the sector absent, so the chains of a port
            // wait while it has many requests open
            if (dir_q[key].size() + eng_outstanding[key] < 12 &&
                (state[chain] == CHAIN_START ? cycle >= due[chain] : merge_answered[chain] != seen[chain])) begin
              push(key, request(BK_OP_READ, line, 64 * sector, 64));
              reads++;
              due[chain] = cycle + MERGE_SNOOP_DELAY;
              state[chain] = CHAIN_READ;
            end
          end
          default: begin
            if (cycle >= due[chain]) begin
              seen[chain] = merge_answered[chain];
              third_q.push_back('{op: THIRD_SNOOP_INV, line: line_of(line), mask: 4'(1 << sector),
                                broadcast: 1'b1, write: 1'b0});
              state[chain] = CHAIN_SNOOP;
            end
          end
        endcase
      end
    end
    wait_idle(4 * wd_bound);
    $display("merge bound: %0d chained reads, port 0 completed %0d requests, %0d past the bound of %0d cycles",
             reads, eng_bound_checks[0] - checked_before, eng_bound_over[0] - over_before, eng_bound);
    $display("merge bound: worst request latency %0d cycles (%s)", latency_worst, latency_worst_what);
    if (eng_bound_checks[0] == checked_before) tb_error("merge bound: no request of port 0 checked");
    fp_expect_parks(0, 0, BK_WAIT_MSHR, "port 0 waits for a free MSHR entry");
  endtask

  // Every port of both instances turns its response ready off and on at random. In the first half the
  // two instances and the third agent write, add and read a few lines that the host also snoops. In the
  // second half they miss over a footprint of twice the cache, with third-agent traffic on part of it,
  // so that fills meet ports without response room. The engine model checks every request against the
  // completion bound from the last time its port's ready rose during its life.
  task automatic throttle_run(input longint cycles);
    longint limit;
    longint next_change[ENGINES];
    for (int key = 0; key < ENGINES; key++) next_change[key] = cycle + longint'($urandom_range(400));
    limit = cycle + cycles;
    while (cycle < limit && tb_errors < 20) begin
      @(posedge clk);
      for (int key = 0; key < ENGINES; key++) begin
        if (cycle < next_change[key]) continue;
        rsp_hold[key] = !rsp_hold[key];
        next_change[key] = cycle + (rsp_hold[key] ? longint'($urandom_range(1500, 1)) :
                                    longint'($urandom_range(2500, 50)));
      end
      if (host_third_lines <= 8 && $urandom_range(63) == 0)
        third_q.push_back('{op: rand_pct(50) ? THIRD_SNOOP_INV : THIRD_SNOOP_SHARED,
                          line: line_of(host_third_base_line + int'($urandom_range(host_third_lines - 1))),
                          mask: 4'($urandom_range(14) + 1), broadcast: 1'b1, write: 1'b0});
    end
    for (int key = 0; key < ENGINES; key++) rsp_hold[key] = 0;
    stop_traffic();
    // once every ready is high, nothing may stay open longer than the bound
    wait_idle(completion_bound() + 1000);
  endtask

  task automatic test_bound_throttle();
    eng_cfg_t config_new;
    longint checked;
    longint worst;
    config_new = traffic();
    config_new.read_pct = 40;
    config_new.write_pct = 30;
    config_new.fp_pct = 15;
    config_new.int_pct = 15;
    config_new.full_line_pct = 50;
    config_new.random_len_pct = 25;
    config_new.base_line = BASE_LINE + 80_000;
    config_new.lines = 8;
    config_new.hot_lines = 0;
    // one request a port keeps the unordered stores to a sector within what the reference model tracks
    config_new.max_outstanding = 1;
    config_new.valid_gap_pct = 10;
    config_new.rsp_stall_pct = 0;
    host_third_base_line = config_new.base_line;
    host_third_lines = 8;
    host_third_permille = 20;
    tb_top.u_host.third_add_pct = 50;
    set_traffic(0, ENGINES - 1, ENG_RANDOM, config_new);
    throttle_run(run_cycles / 2);

    config_new = traffic();
    config_new.base_line = BASE_LINE + 90_000;
    config_new.lines = 2 * LINES;
    config_new.hot_lines = CFG.sets / 2;
    config_new.hot_pct = 20;
    config_new.max_outstanding = 16;
    config_new.rsp_stall_pct = 0;
    host_third_base_line = config_new.base_line;
    host_third_lines = CFG.sets / 2;
    host_third_permille = 10;
    set_traffic(0, ENGINES - 1, ENG_RANDOM, config_new);
    throttle_run(run_cycles / 2);
    host_third_permille = 0;

    checked = 0;
    worst = 0;
    for (int key = 0; key < ENGINES; key++) begin
      checked += eng_bound_checks[key];
      if (eng_bound_worst[key] > worst) worst = eng_bound_worst[key];
    end
    $display("throttled responses: %0d requests checked, worst %0d cycles from acceptance or release, bound %0d",
             checked, worst, eng_bound);
    if (checked == 0) tb_error("throttled responses: no request checked");
    // requests that never complete would hold the final drain for its whole time limit
    if (!engines_idle()) begin
      report();
      $display("FAIL: %0d errors, requests still open", tb_errors);
      $finish;
    end
  endtask

  // A device read of sector 0 fails while a write of another port to sector 1 of the same line
  // reaches the pipe at every offset around the failed fill. The write must complete without an
  // error, and the line must read back what it wrote.
  task automatic test_error_fill_merge();
    longint errors_before[BK_PORTS];
    int line;
    bias_enable_window(0);
    bias_write(0, 12'h060, 32'h1);
    for (int page = 120; page < 124; page++) bias_flip(0, page, 1);
    eng_err_ok[0] = 1;
    for (int round = 0; round < 64; round++) begin
      line = bias_line(120 + round / 16, round % 16);
      for (int port = 0; port < BK_PORTS; port++) errors_before[port] = eng_err_rsp[port];
      mem_fail_read[0].push_back(longint'({line_of(line), 2'd0, 6'd0}));
      push(0, request(BK_OP_READ, line, 0, 64));
      wait_cycles(longint'(mem_latency - 8 + round / 2));
      push(1, request(BK_OP_WRITE, line, 64, 64));
      wait_idle(wd_bound);
      if (eng_err_rsp[0] != errors_before[0] + 1)
        tb_error($sformatf("failed read of line 0x%010h gave %0d error beats", line, eng_err_rsp[0] - errors_before[0]));
      if (eng_err_rsp[1] != errors_before[1])
        tb_error($sformatf("write beside the failed fill of line 0x%010h failed", line));
      push(2, request(BK_OP_READ, line, 0, 256));
      wait_idle(wd_bound);
      if (eng_err_rsp[2] != errors_before[2])
        tb_error($sformatf("read of line 0x%010h after the failed fill failed", line));
    end
    if (mem_fail_read[0].size() != 0) tb_error("an injected read error was never returned");
    eng_err_ok[0] = 0;
    bias_restore();
  endtask

  // The host keeps six snoops to clean sectors of pipe 0 outstanding, spread over the four banks,
  // and sends another whenever one is answered, while three ports stream whole-line reads. A
  // whole-line read of port 0 must still complete within the completion bound, and every snoop
  // within the loaded snoop bound.
  localparam int STORM_OUTSTANDING = 6;

  task automatic test_snoop_storm(input int reads);
    longint pushed;
    longint started;
    int next;
    snoop_checks = 0;
    snoop_worst_valid = 0;
    snoop_worst_accept = 0;
    warm(BURST_STREAM_LINES);
    for (int k = 0; k < BURST_LINES; k++) push(k % BK_PORTS, request(BK_OP_READ, burst_line(k), 0, 256));
    wait_idle(wd_bound);
    set_traffic(1, BK_PORTS - 1, ENG_RANDOM, flat_out(BASE_LINE, BURST_STREAM_LINES, 256));
    wait_cycles(300);
    snoop_answered = 0;
    snoop_measure = 1;
    pushed = 0;
    next = 0;
    for (int round = 0; round < reads && tb_errors < 20; round++) begin
      // the storm runs for a while before each read
      started = cycle;
      while (cycle - started < 200) begin
        while (pushed - snoop_answered < STORM_OUTSTANDING) begin
          third_q.push_back('{op: THIRD_SNOOP_SHARED, line: line_of(burst_line((next / 4) % BURST_LINES)),
                             mask: 4'(1 << (next % 4)), broadcast: 1'b1, write: 1'b0});
          next++;
          pushed++;
        end
        @(posedge clk);
      end

      push(0, request(BK_OP_READ, BASE_LINE + 2 * (round % (BURST_STREAM_LINES / 2)), 0, 256));
      started = cycle;
      while ((dir_q[0].size() != 0 || eng_outstanding[0] != 0) && cycle - started <= completion_bound()) begin
        while (pushed - snoop_answered < STORM_OUTSTANDING) begin
          third_q.push_back('{op: THIRD_SNOOP_SHARED, line: line_of(burst_line((next / 4) % BURST_LINES)),
                             mask: 4'(1 << (next % 4)), broadcast: 1'b1, write: 1'b0});
          next++;
          pushed++;
        end
        @(posedge clk);
      end
      if (dir_q[0].size() != 0 || eng_outstanding[0] != 0)
        tb_error($sformatf("read %0d not complete %0d cycles into a storm of %0d snoops to clean sectors", round,
                           cycle - started, STORM_OUTSTANDING));
    end
    for (int wait_count = 0; wait_count < 2000 && snoop_answered < pushed; wait_count++) @(posedge clk);
    snoop_measure = 0;
    stop_traffic();
    wait_idle(wd_bound);
    $display("snoop storm: %0d snoops, %0d answered, at most %0d cycles from valid, %0d from acceptance (bound %0d)",
             pushed, snoop_answered, snoop_worst_valid, snoop_worst_accept, SNOOP_LOADED);
    if (snoop_answered != pushed) tb_error($sformatf("snoop storm: %0d of %0d snoops answered", snoop_answered, pushed));
  endtask

  // Seven snoop-invalidates to lines of pipe 0 with four M sectors each, then one snoop to a clean
  // sector, leave the host in consecutive cycles while four ports stream whole-line reads. The clean
  // snoop must be answered within the loaded snoop bound. The data snoops are not timed.
  localparam int DIRTY_SNOOPS = 7;

  function automatic int dirty_line(input int index);
    return BURST_BASE + 2 * (BURST_LINES + index);
  endfunction

  task automatic test_snoop_dirty(input int rounds);
    int clean_checks;
    snoop_checks = 0;
    snoop_worst_valid = 0;
    snoop_worst_accept = 0;
    clean_checks = 0;
    warm(BURST_STREAM_LINES);
    for (int k = 0; k < BURST_LINES; k++) push(k % BK_PORTS, request(BK_OP_READ, burst_line(k), 0, 256));
    wait_idle(wd_bound);
    snoop_uncounted.delete();
    for (int k = 0; k < DIRTY_SNOOPS; k++) snoop_uncounted[line_of(dirty_line(k))] = 1;
    for (int round = 0; round < rounds && tb_errors < 20; round++) begin
      third_req_t snoops[$];
      for (int k = 0; k < DIRTY_SNOOPS; k++) push(k % BK_PORTS, request(BK_OP_WRITE, dirty_line(k), 0, 256));
      wait_idle(wd_bound);
      set_traffic(0, BK_PORTS - 1, ENG_RANDOM, flat_out(BASE_LINE, BURST_STREAM_LINES, 256));
      wait_cycles(longint'(300 + round));

      for (int k = 0; k < DIRTY_SNOOPS; k++)
        snoops.push_back('{op: THIRD_SNOOP_INV, line: line_of(dirty_line(k)), mask: 4'hf, broadcast: 1'b1,
                           write: 1'b0});
      // the clean snoop goes last in most rounds, and earlier in the others
      snoops.insert((round % 4 == 3) ? round % DIRTY_SNOOPS : DIRTY_SNOOPS,
                    '{op: THIRD_SNOOP_SHARED, line: line_of(burst_line(round % BURST_LINES)),
                      mask: 4'(1 << (round % 4)), broadcast: 1'b1, write: 1'b0});
      snoop_answered = 0;
      snoop_measure = 1;
      foreach (snoops[i]) third_q.push_back(snoops[i]);
      for (int wait_count = 0; wait_count < 1000 && (snoop_answered < 1 || host_busy != 0); wait_count++)
        @(posedge clk);
      snoop_measure = 0;
      if (snoop_answered != 1) tb_error($sformatf("dirty snoops round %0d: the clean snoop was not answered", round));
      clean_checks++;
      stop_traffic();
      wait_idle(wd_bound);
    end
    snoop_uncounted.delete();
    $display("dirty snoops: %0d rounds, clean snoop at most %0d cycles from valid, %0d from acceptance (bound %0d)",
             clean_checks, snoop_worst_valid, snoop_worst_accept, SNOOP_LOADED);
    if (snoop_checks != longint'(clean_checks) || snoop_checks == 0)
      tb_error($sformatf("dirty snoops: %0d clean snoops checked in %0d rounds", snoop_checks, clean_checks));
  endtask
