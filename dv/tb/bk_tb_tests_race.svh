  // completion latency

  longint latency_worst;
  string latency_worst_what;
  longint latency_requests;
  longint latency_over;
  longint latency_active_worst;
  int latency_rt;

  // the specification's completion bound, at the largest round trip the test has used
  function automatic longint completion_bound();
    int entry_lives;
    int grants;
    int competitors;
    entry_lives = (2 * BK_PORTS * CFG.wait_depth + CFG.mshrs - 1) / CFG.mshrs;
    entry_lives += (BK_PORTS * CFG.wait_depth + CFG.ways - 1) / CFG.ways;
    grants = entry_lives + 2 * CFG.wait_depth + 3;
    competitors = AGENTS + 1;
    return longint'(grants) * longint'(competitors) * longint'(latency_rt) + 1000;
  endfunction

  // latency counts from the acceptance, or from the release of the last backpressure if that is later,
  // as the bound does; active counts every cycle from the acceptance in which the response ready was high
  function automatic void latency_done(input int key, input bk_eng_req_t head, input longint latency,
                                       input longint active);
    latency_requests++;
    if (active > latency_active_worst) latency_active_worst = active;
    if (latency > latency_worst) begin
      latency_worst = latency;
      latency_worst_what = $sformatf(
          "engine %0d.%0d id %0d opcode %0d addr 0x%012h len %0d",
          key / BK_PORTS,
          key % BK_PORTS,
          head.id,
          head.opcode,
          head.addr,
          head.len
      );
    end
    if (latency > completion_bound()) begin
      latency_over++;
      tb_error($sformatf(
               "engine %0d.%0d id %0d: addr 0x%012h len %0d completed after %0d cycles, bound %0d",
               key / BK_PORTS,
               key % BK_PORTS,
               head.id,
               head.addr,
               head.len,
               latency,
               completion_bound()
               ));
    end
  endfunction

  function automatic void latency_report();
    $display("request latency: %0d requests, worst %0d cycles (%s), bound %0d, %0d past it",
             latency_requests, latency_worst, latency_worst_what, completion_bound(), latency_over);
    $display("request latency without the cycles of held responses: worst %0d cycles", latency_active_worst);
  endfunction

  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    if (host_rt > latency_rt) latency_rt = host_rt;
    eng_bound = completion_bound();
  end
  /* verilator lint_on BLKSEQ */

  for (genvar inst = 0; inst < AGENTS; inst++) begin : g_latency
    // backpressure on the instance's host and AXI channels
    logic host_ready;
    logic axi_ready;
    logic shared_ready;
    assign host_ready = tb_top.host_req_ready[inst] && tb_top.host_srsp_ready[inst];
    assign axi_ready = tb_top.g_inst[inst].axi_ar_ready && tb_top.g_inst[inst].axi_aw_ready;
    assign shared_ready = host_ready && axi_ready && tb_top.g_inst[inst].axi_w_ready;

    for (genvar port = 0; port < BK_PORTS; port++) begin : g_port
      bk_eng_req_t head[64];
      longint started[64];
      longint held_then[64];
      bit open[64];
      longint held;
      longint released;
      int flits_left;

      /* verilator lint_off BLKSEQ */
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          held = 0;
          released = 0;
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
                           cycle - (released > started[beat.id] ? released : started[beat.id]),
                           cycle - started[beat.id] - (held - held_then[beat.id]));
            end
          end
          if (!tb_top.g_inst[inst].eng_rsp_ready[port]) held++;
          if (!tb_top.g_inst[inst].eng_rsp_ready[port] || !shared_ready) released = cycle + 1;
        end
      end
      /* verilator lint_on BLKSEQ */
    end
  end

  localparam int CONTENTION_LINES = 6;

  // both instances and the third agent write and add whole lines of a few lines while the host snoops them
  task automatic test_contention();
    eng_cfg_t config_new;
    longint   limit;
    config_new = traffic();
    config_new.read_pct = 30;
    config_new.write_pct = 30;
    config_new.fp_pct = 20;
    config_new.int_pct = 20;
    config_new.full_line_pct = 100;
    config_new.random_len_pct = 0;
    config_new.base_line = BASE_LINE + 700;
    config_new.lines = CONTENTION_LINES;
    config_new.hot_lines = 0;
    // one request a port keeps the unordered stores to a sector within what the reference model tracks
    config_new.max_outstanding = 1;
    config_new.valid_gap_pct = 10;
    // responses are taken at once, so that the bound counts every request from its acceptance
    config_new.rsp_stall_pct = 0;
    host_third_base_line = config_new.base_line;
    host_third_lines = CONTENTION_LINES;
    host_third_permille = 20;
    tb_top.u_host.third_add_pct = 50;
    set_traffic(0, ENGINES - 1, ENG_RANDOM, config_new);

    limit = cycle + run_cycles;
    while (cycle < limit && tb_errors < 20) begin
      wait_cycles(longint'($urandom_range(96, 32)));
      third_q.push_back('{op: rand_pct(50) ? THIRD_SNOOP_INV : THIRD_SNOOP_SHARED,
                        line: line_of(config_new.base_line + int'($urandom_range(CONTENTION_LINES - 1))),
                        mask: 4'($urandom_range(14) + 1), broadcast: 1'b1, write: 1'b0});
    end
    stop_traffic();
    wait_idle(4 * wd_bound);
    $display("contention at a %0d-cycle round trip: worst request latency %0d cycles, bound %0d", host_rt,
             latency_worst, completion_bound());
    if (latency_worst > completion_bound()) tb_error("a request under contention completed past the bound");
  endtask

  // tag pipeline counterexamples replayed from the ports

  // The ports cannot place an op in a given pipe stage, so each case sweeps the arrival of its late
  // request or snoop one cycle a round over the whole window of the collision, each round on fresh lines.
  // The host round trip is shortened to keep the window small. Outcomes are checked by the reference
  // model, the host model and the completion bound in every round.

  localparam int CASE_PORT = 0;
  localparam int CASE_BASE = BASE_LINE + 20_000;

  int case_errors;
  int case_line;
  int case_other;
  longint case_rounds;

  // directed traffic without flit gaps or response stalls, so that a sweep moves a collision by one cycle
  function automatic void case_quiet_port(input int key);
    eng_mode[key] = ENG_DIRECTED;
    eng_cfg[key] = traffic();
    eng_cfg[key].max_outstanding = 64;
    eng_cfg[key].valid_gap_pct = 0;
    eng_cfg[key].rsp_stall_pct = 0;
  endfunction

  // a fresh line for every round, so that no round inherits the state of another
  function automatic int case_next_line();
    case_line++;
    return CASE_BASE + case_line;
  endfunction

  // other lines of the set come from a region of their own
  function automatic int case_set_line(input int line);
    case_other++;
    return ((CASE_BASE + 32'h10_0000) / CFG.sets + case_other) * CFG.sets + line % CFG.sets;
  endfunction

  function automatic tb_req_t case_request(input bk_eng_op_e op, input int line, input logic [3:0] mask);
    int first;
    int last;
    first = 0;
    last  = 3;
    while (!mask[first]) first++;
    while (!mask[last]) last--;
    return request(op, line, 64 * first, 64 * (last - first + 1));
  endfunction

  function automatic void case_begin(input string name);
    $display("pipe case %s", name);
    case_errors = tb_errors;
    case_rounds = 0;
  endfunction

  task automatic case_round_done(input string name);
    longint start;
    start = cycle;
    case_rounds++;
    while (!engines_idle() || host_busy != 0 || third_q.size() != 0) begin
      @(posedge clk);
      if (cycle - start > completion_bound()) begin
        tb_error($sformatf(
                 "pipe case %s round %0d: requests still open after %0d cycles",
                 name,
                 case_rounds,
                 completion_bound()
                 ));
        for (int key = 0; key < ENGINES; key++)
        if (eng_outstanding[key] != 0) $display("  engine %0d: %0d outstanding", key, eng_outstanding[key]);
        return;
      end
    end
  endtask

  // every case also leaves no error recorded by the block
  task automatic case_end(input string name);
    logic [31:0] status;
    read_reg(0, 12'h050, status);
    if (status != 0) tb_error($sformatf("pipe case %s: ERR_STATUS 0x%08h", name, status));
    $display("pipe case %s: %0d rounds, %0s", name, case_rounds, tb_errors == case_errors ? "ok" : $sformatf
             ("%0d errors", tb_errors - case_errors));
  endtask

  // the ways of the line's set other than its own are taken by misses that the host leaves unordered for
  // a while, so that the next miss in the set must evict the line
  function automatic void case_pin_set(input int line, input int hold_cycles);
    for (int k = 1; k < CFG.ways; k++) begin
      int other;
      other = case_set_line(line);
      defer_q.push_back('{agent: 0, line: line_of(other), cycles: hold_cycles});
      push(1 + k % 3, request(BK_OP_READ, other, 0, 64));
    end
  endfunction

  // pipe_dr1_fill_overtake: read A sector 0, write A sectors 1 and 0, then a read of sector 0 swept
  // across the fill of sector 0. The read must return the write's data. Which round puts the read in T2
  // in the cycle of the install is not seen.
  task automatic case_dr1_fill_overtake();
    case_begin("pipe_dr1_fill_overtake");
    for (int offset = 0; offset <= host_rt + 60; offset++) begin
      int line;
      line = case_next_line();
      push(CASE_PORT, case_request(BK_OP_READ, line, 4'b0001));
      push(CASE_PORT, case_request(BK_OP_WRITE, line, 4'b0011));
      wait_cycles(longint'(offset));
      push(CASE_PORT, case_request(BK_OP_READ, line, 4'b0001));
      case_round_done("pipe_dr1_fill_overtake");
    end
    case_end("pipe_dr1_fill_overtake");
  endtask

  // pipe_park_forward: a write miss, then a read and a two-sector write of the same sector in back-to-back
  // cycles, swept across its fill. The read must return the first write's data and not the second's.
  // Whether the read parks in T3 while the write is in T2 is not seen.
  task automatic case_park_forward();
    case_begin("pipe_park_forward");
    for (int offset = 0; offset <= host_rt + 60; offset++) begin
      int line;
      line = case_next_line();
      push(CASE_PORT, case_request(BK_OP_WRITE, line, 4'b0001));
      wait_cycles(longint'(offset));
      push(CASE_PORT, case_request(BK_OP_READ, line, 4'b0001));
      push(CASE_PORT, case_request(BK_OP_WRITE, line, 4'b0011));
      push(CASE_PORT, case_request(BK_OP_READ, line, 4'b0011));
      case_round_done("pipe_park_forward");
    end
    case_end("pipe_park_forward");
  endtask

  // pipe_park_window: a second write of a missing sector swept across the fill. It must complete within
  // the bound, and a later read must see it. The park in the cycle of the install is not seen.
  task automatic case_park_window();
    case_begin("pipe_park_window");
    for (int offset = 0; offset <= host_rt + 60; offset++) begin
      int line;
      line = case_next_line();
      push(CASE_PORT, case_request(BK_OP_WRITE, line, 4'b0001));
      wait_cycles(longint'(offset));
      push(CASE_PORT, case_request(BK_OP_WRITE, line, 4'b0001));
      case_round_done("pipe_park_window");
      push(CASE_PORT, case_request(BK_OP_READ, line, 4'b0001));
      case_round_done("pipe_park_window");
    end
    case_end("pipe_park_window");
  endtask

  // pipe_release_race: a read of sector 1 swept across the fill that completes the line's only other
  // miss. The read must complete with memory data and the block must record no error, which a grant for
  // a released entry would cause. Whether its miss adds to the entry in the cycle of the release is not seen.
  task automatic case_release_race();
    case_begin("pipe_release_race");
    for (int offset = 0; offset <= host_rt + 60; offset++) begin
      int line;
      line = case_next_line();
      push(CASE_PORT, case_request(BK_OP_READ, line, 4'b0001));
      wait_cycles(longint'(offset));
      push(CASE_PORT, case_request(BK_OP_READ, line, 4'b0010));
      case_round_done("pipe_release_race");
    end
    case_end("pipe_release_race");
  endtask

  // pipe_deferred_primary: a write miss and a younger read of its sector are taken, then hits fill the
  // port's response buffer while the engine holds its responses. The hold is released swept across the
  // fill. The deferral itself is not seen at the ports, so a round counts as deferred when the grant went
  // out well ahead of the release and its acknowledge came after it, which only a deferred primary does.
  task automatic case_deferred_primary();
    int warm_line;
    int deferred;
    case_begin("pipe_deferred_primary");
    warm_line = case_next_line();
    push(CASE_PORT, request(BK_OP_READ, warm_line, 0, 256));
    case_round_done("pipe_deferred_primary");
    deferred = 0;
    for (int offset = 0; offset <= host_rt + 60; offset++) begin
      int line;
      int first;
      int first_grant;
      longint released;
      bit granted_early;
      line = case_next_line();
      first = tb_top.u_host.compack_log_line.size();
      first_grant = tb_top.u_host.grant_log_line.size();
      rsp_hold[CASE_PORT] = 1;
      push(CASE_PORT, case_request(BK_OP_WRITE, line, 4'b0001));
      push(CASE_PORT, case_request(BK_OP_READ, line, 4'b0001));
      for (int k = 0; k < 3; k++) push(CASE_PORT, request(BK_OP_READ, warm_line, 0, 256));
      wait_cycles(longint'(offset));
      rsp_hold[CASE_PORT] = 0;
      released = cycle;
      case_round_done("pipe_deferred_primary");
      granted_early = 0;
      for (int i = first_grant; i < tb_top.u_host.grant_log_line.size(); i++) begin
        bit mine;
        mine = tb_top.u_host.grant_log_line[i] == line_of(line);
        if (mine && tb_top.u_host.grant_log_cycle[i] + 24 < released) granted_early = 1;
      end
      for (int i = first; i < tb_top.u_host.compack_log_line.size(); i++) begin
        bit mine;
        mine = tb_top.u_host.compack_log_line[i] == line_of(line);
        if (mine && granted_early && tb_top.u_host.compack_log_cycle[i] > released) deferred++;
      end
    end
    $display("pipe case pipe_deferred_primary: %0d rounds acknowledged the fill after the release", deferred);
    if (deferred == 0) tb_error("pipe case pipe_deferred_primary: no fill was deferred");
    case_end("pipe_deferred_primary");
  endtask

  // pipe_wait_reserve: every MSHR entry is held by misses of the other ports that the host leaves
  // unordered, then the case port sends more new misses to one pipe than its wait buffer holds. Every
  // request must complete. How many were taken is printed, since the request queue in front of the wait
  // buffer hides which ones the arbiter picked.
  task automatic case_wait_reserve();
    case_begin("pipe_wait_reserve");
    for (int round = 0; round < 3; round++) begin
      longint accepted;
      int count;
      for (int i = 0; i < CFG.mshrs + 8; i++) begin
        int line;
        line = case_next_line();
        defer_q.push_back('{agent: 0, line: line_of(line), cycles: 1500});
        push(1 + i % 3, request(BK_OP_READ, line, 0, 64));
      end
      wait_cycles(400);
      accepted = eng_accepted[CASE_PORT];
      count = CFG.wait_depth + 4 * round + 3;
      // lines of one set parity go to one pipe
      for (int i = 0; i < count; i++) begin
        int line;
        line = case_next_line();
        if (line % 2 != 0) line = case_next_line();
        push(CASE_PORT, request(BK_OP_READ, line, 64 * (i % 4), 64));
      end
      wait_cycles(600);
      $display(
          "pipe case pipe_wait_reserve round %0d: %0d of %0d requests taken while the MSHR file was full",
          round, eng_accepted[CASE_PORT] - accepted, count);
      case_round_done("pipe_wait_reserve");
    end
    case_end("pipe_wait_reserve");
  endtask

  localparam int FOUND_WAY = 0;
  localparam int FOUND_VICTIM = 1;
  localparam int FOUND_TRACKER = 2;
  localparam int FOUND_NONE = 3;
  localparam int FOUND_UNSURE = 4;

  // where the first snoop response for sector 0 of the line after index first says the sector was:
  // kept in S or with data from a snoop-shared tells the way from the victim buffer, and for a
  // snoop-invalidate with data the victim hit counter decides
  function automatic int case_snoop_found(input int line, input int first, input bit shared,
                                          input bit counted);
    for (int i = first; i < tb_top.u_host.srsp_log_line.size(); i++) begin
      if (tb_top.u_host.srsp_log_agent[i] != 0 || tb_top.u_host.srsp_log_line[i] != line_of(line)) continue;
      if (tb_top.u_host.srsp_log_wbpend[i][0]) return FOUND_TRACKER;
      if (!tb_top.u_host.srsp_log_data[i][0]) return FOUND_NONE;
      if (tb_top.u_host.srsp_log_kept[i][0]) return FOUND_WAY;
      if (shared) return FOUND_VICTIM;
      return counted ? FOUND_VICTIM : FOUND_WAY;
    end
    return FOUND_UNSURE;
  endfunction

  // victim cases: store to sector 0 of A in a pinned set, then a miss of B in the set evicts A while a
  // snoop of A arrives swept across the eviction, capture and write-back start. The capture cycle and
  // the data source of the snoop answer are not seen, only where the answer says the sector was.
  task automatic case_victim_round(input string name, input bit second_store, input int b_sector,
                                   input int snoop_offset, input bit snoop_shared, input bit read_back,
                                   output int found, output bit uncounted);
    int line;
    int other;
    int first;
    longint counted_before;
    longint counted_after;
    line  = case_next_line();
    other = case_set_line(line);
    case_pin_set(line, 4 * host_rt + 200);
    wait_cycles(40);
    push(CASE_PORT, case_request(BK_OP_WRITE, line, 4'b0001));
    if (second_store) push(CASE_PORT, case_request(BK_OP_WRITE, line, 4'b0001));
    wait_port(CASE_PORT, completion_bound());
    read_counter(0, 9, counted_before);
    first = tb_top.u_host.srsp_log_line.size();
    // the block takes a snoop some cycles after it is offered, so the sweep starts with the snoop ahead
    if (snoop_offset < 0) begin
      third_q.push_back('{op: snoop_shared ? THIRD_SNOOP_SHARED : THIRD_SNOOP_INV, line: line_of(line),
                        mask: 4'b0001, broadcast: 1'b1, write: 1'b0});
      wait_cycles(longint'(snoop_offset) * -1);
      push(CASE_PORT, case_request(b_sector == 0 ? BK_OP_READ : BK_OP_WRITE, other, 4'(1 << b_sector)));
    end else begin
      push(CASE_PORT, case_request(b_sector == 0 ? BK_OP_READ : BK_OP_WRITE, other, 4'(1 << b_sector)));
      wait_cycles(longint'(snoop_offset));
      third_q.push_back('{op: snoop_shared ? THIRD_SNOOP_SHARED : THIRD_SNOOP_INV, line: line_of(line),
                        mask: 4'b0001, broadcast: 1'b1, write: 1'b0});
    end
    if (read_back) push(CASE_PORT, case_request(BK_OP_READ, line, 4'b0001));
    case_round_done(name);
    read_counter(0, 9, counted_after);
    found = case_snoop_found(line, first, snoop_shared, counted_after != counted_before);
    uncounted = !read_back && (found == FOUND_VICTIM || found == FOUND_TRACKER) &&
        counted_after == counted_before;
    push(2, case_request(BK_OP_READ, line, 4'b0001));
    case_round_done(name);
  endtask

  // each round is sorted by where the snoop found sector 0 of A: still in the way, in the victim buffer
  // (taken from the write-back), in the tracker, or gone after its write-back; the sweep must reach the
  // victim buffer, and for the write-back race also the tracker
  task automatic case_victims(input string name, input bit second_store, input int b_sector,
                              input int snoop_span, input bit read_back, input bit need_tracker,
                              input bit every_entry);
    int seen[5];
    int uncounted[5];
    seen = '{default: 0};
    uncounted = '{default: 0};
    case_begin(name);
    for (int offset = -snoop_span; offset <= snoop_span; offset++) begin
      int found;
      bit missed;
      case_victim_round(name, second_store, b_sector, offset, offset % 2 == 0, read_back, found, missed);
      seen[found]++;
      if (missed) uncounted[found]++;
    end
    $display(
        "pipe case %s: sector found in the way %0d, victim buffer %0d, tracker %0d, gone %0d, unknown %0d",
        name, seen[FOUND_WAY], seen[FOUND_VICTIM], seen[FOUND_TRACKER], seen[FOUND_NONE], seen[FOUND_UNSURE]);
    if (seen[FOUND_VICTIM] == 0)
      tb_error($sformatf("pipe case %s: no snoop met the sector in the victim buffer", name));
    if (need_tracker && seen[FOUND_TRACKER] == 0)
      tb_error($sformatf("pipe case %s: no snoop met the sector in the tracker", name));
    if (every_entry) case_victims_at_once(name);
    if (uncounted[FOUND_VICTIM] + uncounted[FOUND_TRACKER] != 0)
      tb_error($sformatf(
               "pipe case %s: victim hit counter stayed for %0d snoops in the buffer, %0d in the tracker",
               name,
               uncounted[FOUND_VICTIM],
               uncounted[FOUND_TRACKER]
               ));
    case_end(name);
  endtask

  // the host request channel is held while one set after another evicts its dirty line, so that several
  // victim entries hold a single dirty sector when the snoops arrive; the block moves some of them to the
  // tracker all the same, so how many entries are reached is printed and not required
  task automatic case_victims_at_once(input string name);
    int lines[];
    int others[];
    int first;
    int taken;
    int sets;
    string found;
    // the pins of every set must find MSHR entries at once, or a late pin evicts the stored line early
    sets = (CFG.mshrs - 8) / CFG.ways;
    if (sets > CFG.victims) sets = CFG.victims;
    lines  = new[sets];
    others = new[sets];
    foreach (lines[j]) begin
      lines[j]  = case_next_line();
      others[j] = case_set_line(lines[j]);
      case_pin_set(lines[j], 1200);
    end
    wait_cycles(40);
    foreach (lines[j]) push(CASE_PORT, case_request(BK_OP_WRITE, lines[j], 4'b0001));
    wait_port(CASE_PORT, completion_bound());
    first = tb_top.u_host.srsp_log_line.size();
    snoop_lat_max[0] = 0;
    host_req_stall_pct = 100;
    foreach (lines[j]) push(CASE_PORT, case_request(BK_OP_WRITE, others[j], 4'b0010));
    wait_cycles(100);
    foreach (lines[j])
      third_q.push_back('{op: THIRD_SNOOP_SHARED, line: line_of(lines[j]), mask: 4'b0001, broadcast: 1'b1,
                        write: 1'b0});
    wait_cycles(200);
    host_req_stall_pct = 0;
    foreach (lines[j]) push(CASE_PORT, case_request(BK_OP_READ, lines[j], 4'b0001));
    case_round_done(name);
    taken = 0;
    found = "";
    foreach (lines[j]) begin
      int where;
      where = case_snoop_found(lines[j], first, 1, 0);
      found = {found, $sformatf(" %0d", where)};
      if (where == FOUND_VICTIM) taken++;
    end
    $display(
        "pipe case %s: %0d victim entries emptied at once (found:%s), snoops answered in %0d cycles",
        name, taken, found, snoop_lat_max[0]);
  endtask

  // +case=NAME replays one case alone
  task automatic test_pipe_cases();
    string only;
    if (!$value$plusargs("case=%s", only)) only = "";
    for (int key = 0; key < BK_PORTS; key++) case_quiet_port(key);
    host_rt = 40;
    host_split_pct = 0;
    case_line = 0;
    case_other = 0;
    if (only == "" || only == "pipe_dr1_fill_overtake") case_dr1_fill_overtake();
    if (only == "" || only == "pipe_park_forward") case_park_forward();
    if (only == "" || only == "pipe_park_window") case_park_window();
    if (only == "" || only == "pipe_release_race") case_release_race();
    if (only == "" || only == "pipe_deferred_primary") case_deferred_primary();
    if (only == "" || only == "pipe_wait_reserve") case_wait_reserve();
    if (only == "" || only == "pipe_dr3_snoop_uncaptured")
      case_victims("pipe_dr3_snoop_uncaptured", 1, 0, 24, 0, 0, 0);
    if (only == "" || only == "pipe_dr4_victim_taken")
      case_victims("pipe_dr4_victim_taken", 0, 1, 24, 1, 0, 1);
    if (only == "" || only == "pipe_snoop_send") case_victims("pipe_snoop_send", 0, 0, 32, 0, 1, 0);
  endtask
