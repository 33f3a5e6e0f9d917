  // relative timing sweeps

  localparam int ORDER_GRANT = 0;
  localparam int ORDER_R = 1;
  localparam int ORDER_AR = 2;
  localparam int ORDER_GRANT_VALID = 3;
  localparam int ORDER_FILL_LINE = BASE_LINE + 32'h1_0000;
  localparam int ORDER_MSHR_LINE = BASE_LINE + 32'h2_0000;
  localparam int ORDER_STREAM_LINE = BASE_LINE + 32'h3_0000;
  localparam int ORDER_DEV_PAGE = 64;
  localparam int ORDER_FLIP_PAGE = 200;
  localparam int ORDER_LEAD_LIMIT = 40;
  // offsets from the first grant from which the MSHR sweep waits for that grant before it aims
  localparam int ORDER_NEAR = 3;

  // events of instance 0 that the sweeps are timed against
  longint order_grant_at[$];
  longint order_grant_valid_at[$];
  bit order_rsp_shown;
  longint order_r_at[$];
  longint order_ar_at[$];
  longint order_accept_at[BK_PORTS][$];
  longint order_present_at[BK_PORTS][$];
  bit order_presented[BK_PORTS];
  bit order_rsp_open;
  bit order_r_open;
  bit order_ar_was;
  int order_flits_left[BK_PORTS];
  int order_pushed[BK_PORTS];

  // offsets a sweep reached, and how often
  int order_reach[int];

  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    if (!rst_n) begin
      order_rsp_open = 0;
      order_rsp_shown = 0;
      order_r_open = 0;
      order_ar_was = 0;
      for (int port = 0; port < BK_PORTS; port++) begin
        order_flits_left[port] = 0;
        order_presented[port]  = 0;
      end
    end else begin
      if (tb_top.host_rsp_valid[0] && !order_rsp_open && !order_rsp_shown) begin
        if (tb_top.host_rsp[0].op == BK_HRSP_GRANT) order_grant_valid_at.push_back(cycle);
        order_rsp_shown = 1;
      end
      if (tb_top.host_rsp_valid[0] && tb_top.host_rsp_ready[0]) begin
        if (!order_rsp_open && tb_top.host_rsp[0].op == BK_HRSP_GRANT) order_grant_at.push_back(cycle);
        order_rsp_open  = !tb_top.host_rsp[0].last;
        order_rsp_shown = 0;
      end
      if (tb_top.g_inst[0].axi_r_valid && tb_top.g_inst[0].axi_r_ready) begin
        if (!order_r_open) order_r_at.push_back(cycle);
        order_r_open = !tb_top.g_inst[0].axi_r.last;
      end
      if (tb_top.g_inst[0].axi_ar_valid && !order_ar_was) order_ar_at.push_back(cycle);
      order_ar_was = tb_top.g_inst[0].axi_ar_valid && !tb_top.g_inst[0].axi_ar_ready;
      for (int port = 0; port < BK_PORTS; port++) begin
        if (tb_top.g_inst[0].eng_req_valid[port] && order_flits_left[port] == 0 && !order_presented[port]) begin
          order_present_at[port].push_back(cycle);
          order_presented[port] = 1;
        end
        if (tb_top.g_inst[0].eng_req_valid[port] && tb_top.g_inst[0].eng_req_ready[port]) begin
          bk_eng_req_t flit;
          tb_req_t shape;
          flit = tb_top.g_inst[0].eng_req[port];
          if (order_flits_left[port] == 0) begin
            shape = '0;
            shape.opcode = flit.opcode;
            shape.addr = flit.addr;
            shape.len = flit.len;
            order_flits_left[port] = request_flits(shape);
            order_accept_at[port].push_back(cycle);
            order_presented[port] = 0;
          end
          order_flits_left[port]--;
        end
      end
    end
  end
  /* verilator lint_on BLKSEQ */

  function automatic longint order_event_after(input int kind, input longint from);
    longint found;
    found = -1;
    case (kind)
      ORDER_GRANT:
      for (int i = order_grant_at.size() - 1; i >= 0 && order_grant_at[i] >= from; i--) found = order_grant_at[i];
      ORDER_R: for (int i = order_r_at.size() - 1; i >= 0 && order_r_at[i] >= from; i--) found = order_r_at[i];
      ORDER_GRANT_VALID:
      for (int i = order_grant_valid_at.size() - 1; i >= 0 && order_grant_valid_at[i] >= from; i--)
      found = order_grant_valid_at[i];
      default: for (int i = order_ar_at.size() - 1; i >= 0 && order_ar_at[i] >= from; i--) found = order_ar_at[i];
    endcase
    return found;
  endfunction

  task automatic order_await(input int kind, input longint from, output longint at);
    longint start;
    start = cycle;
    at = order_event_after(kind, from);
    while (at < 0 && cycle - start <= wd_bound) begin
      @(posedge clk);
      at = order_event_after(kind, from);
    end
    if (at < 0) tb_error($sformatf("sweep: event %0d expected after cycle %0d never came", kind, from));
  endtask

  // cycle of the host request of this agent for the line, sent at or after a trace position
  // a negative line stands for any line
  task automatic order_host_request(input int line, input int from, output longint at);
    longint start;
    int index;
    logic [BK_LINE_W-1:0] wanted;
    start = cycle;
    index = from;
    wanted = line_of(line);
    at = -1;
    while (at < 0 && cycle - start <= wd_bound) begin
      for (; index < host_req_trace.size() && at < 0; index++)
      if (host_req_trace[index].agent == 0 && (line < 0 || host_req_trace[index].line == wanted) &&
          host_req_trace[index].op inside {BK_HREQ_RD_SHARED, BK_HREQ_RD_OWN, BK_HREQ_UPGRADE})
        at = host_req_trace[index].cycle;
      if (at < 0) @(posedge clk);
    end
    if (at < 0) tb_error($sformatf("sweep: no host request for line 0x%010h", line));
  endtask

  // acceptance cycle of the request at a position of the port's acceptance list
  task automatic order_accepted(input int port, input int index, output longint at);
    longint start;
    start = cycle;
    while (order_accept_at[port].size() <= index && cycle - start <= wd_bound) @(posedge clk);
    if (order_accept_at[port].size() <= index) begin
      tb_error($sformatf("sweep: request of port %0d never accepted", port));
      at = -1;
    end else begin
      at = order_accept_at[port][index];
    end
  endtask

  // first cycle in which the request at a position of the port's list was presented
  task automatic order_presented_at(input int port, input int index, output longint at);
    longint start;
    start = cycle;
    while (order_present_at[port].size() <= index && cycle - start <= wd_bound) @(posedge clk);
    if (order_present_at[port].size() <= index) begin
      tb_error($sformatf("sweep: request of port %0d never presented", port));
      at = -1;
    end else begin
      at = order_present_at[port][index];
    end
  endtask

  task automatic order_wait_until(input longint at);
    while (cycle < at) @(posedge clk);
  endtask

  // directed requests with no gaps between flits and no random response stalls, so that an aim holds
  function automatic void order_push(input int key, input tb_req_t item);
    if (key < BK_PORTS) order_pushed[key]++;
    push(key, item);
    eng_cfg[key].valid_gap_pct = 0;
    eng_cfg[key].rsp_stall_pct = 0;
  endfunction

  function automatic bk_eng_op_e order_add(input int line);
    return line[1] ? BK_OP_ADD_INT32 : BK_OP_ADD_FP32;
  endfunction

  // the aim moves by the last miss, so that the next target is hit exactly
  function automatic int order_steer(input int lead, input longint offset, input int target);
    int next;
    next = lead + int'(offset) - target;
    if (next > ORDER_LEAD_LIMIT) next = ORDER_LEAD_LIMIT;
    if (next < -ORDER_LEAD_LIMIT) next = -ORDER_LEAD_LIMIT;
    return next;
  endfunction

  function automatic void order_note(input longint offset);
    if (order_reach.exists(int'(offset))) order_reach[int'(offset)]++;
    else order_reach[int'(offset)] = 1;
  endfunction

  function automatic bit order_missing(input int target);
    return !order_reach.exists(target);
  endfunction

  // a sweep that did not reach every offset of its window has not tested what it names
  function automatic void order_check_reach(input string name, input int first, input int last);
    string seen;
    int missing;
    seen = "";
    missing = 0;
    foreach (order_reach[offset]) seen = {seen, $sformatf(" %0d:%0d", offset, order_reach[offset])};
    $display("%s: offsets reached (offset:rounds)%s", name, seen);
    for (int offset = first; offset <= last; offset++)
    if (!order_reach.exists(offset)) begin
      missing++;
      tb_error($sformatf("%s: no round reached offset %0d", name, offset));
    end
    if (missing == 0) $display("%s: every offset from %0d to %0d reached", name, first, last);
  endfunction

  // requests of one port to one sector around the fill of an earlier miss

  // sector requests that must take effect in acceptance order: a whole-sector write, a read that
  // must return it, and an add that the read must not see
  function automatic void order_followers(input int key, input int line, input int sector);
    tb_req_t item;
    item = request(BK_OP_WRITE, line, 64 * sector, 64);
    order_push(key, item);
    order_push(key, request(BK_OP_READ, line, 64 * sector, 64));
    order_push(key, request(order_add(line), line, 64 * sector, 64));
    order_push(key, request(BK_OP_READ, line, 0, 256));
  endfunction

  function automatic void order_primary(input int key, input int variant, input int line, input int sector);
    case (variant)
      0: order_push(key, request(BK_OP_WRITE, line, 64 * sector, 64));
      1: order_push(key, request(BK_OP_READ, line, 64 * sector, 64));
      2: order_push(key, request(BK_OP_WRITE, line, 0, 256));
      default: order_push(key, request(BK_OP_READ, line, 0, 256));
    endcase
  endfunction

  // one round: a miss, then from the same port its followers at the target offset from the grant;
  // with hold set the port keeps its response ready low from the miss until well after the fill
  task automatic order_fill_round(input int round, input int variant, input int target, input bit hold, inout int lead);
    int line;
    int other_line;
    int key;
    int sector;
    int trace_from;
    int accept_index;
    longint completed_before;
    longint host_at;
    longint grant_at;
    longint follower_at;
    line = ORDER_FILL_LINE + 5 * round + variant;
    other_line = ORDER_FILL_LINE + 32'h8000 + round;
    key = round % BK_PORTS;
    sector = (round / BK_PORTS) % 4;
    trace_from = host_req_trace.size();

    order_primary(key, variant, line, sector);
    if (hold) begin
      order_push((key + 2) % BK_PORTS, request(BK_OP_READ, other_line, 0, 256));
      completed_before = eng_completed[(key+2)%BK_PORTS];
    end
    order_host_request(line, trace_from, host_at);
    if (hold) rsp_hold[key] = 1;

    order_wait_until(host_at + longint'(host_rt) + longint'(target - lead));
    accept_index = order_accept_at[key].size();
    order_followers(key, line, sector);
    order_push((key + 1) % BK_PORTS, request(BK_OP_READ, line, 64 * sector, 64));
    order_accepted(key, accept_index, follower_at);
    order_await(ORDER_GRANT, host_at, grant_at);
    order_note(follower_at - grant_at);
    lead = order_steer(lead, follower_at - grant_at, target);
    if (tb_trace)
      $display(
          "[%0d] sweep round %0d: target %0d, followers accepted %0d cycles from the grant",
          cycle,
          round,
          target,
          follower_at - grant_at
      );

    if (hold) begin
      order_wait_until(grant_at + 64);
      // the other port's miss must not wait for the held port
      if (eng_completed[(key+2)%BK_PORTS] == completed_before)
        tb_error($sformatf(
                 "sweep round %0d: read of line 0x%010h on port %0d did not complete while port %0d held its responses",
                 round,
                 other_line,
                 (key + 2) % BK_PORTS,
                 key
                 ));
      rsp_hold[key] = 0;
    end
    wait_idle(wd_bound);
  endtask

  task automatic test_order_fill_sweep(input bit hold, input int first, input int last);
    int lead;
    int round;
    host_rt = 60;
    // the completion bound is counted at the round trip of this test
    latency_rt = host_rt;
    order_reach.delete();
    lead  = 0;
    round = 0;
    for (int variant = 0; variant < 4; variant++) begin
      for (int target = first; target <= last; target++) begin
        order_fill_round(round, variant, target, hold, lead);
        round++;
      end
    end
    // one more pass for offsets the steering overshot
    for (int target = first; target <= last; target++) begin
      if (!order_missing(target)) continue;
      order_fill_round(round, target % 4, target, hold, lead);
      round++;
    end
    order_check_reach(hold ? "order_hold_sweep" : "order_fill_sweep", first, last);
  endtask

  // the MSHR file full while all four ports replay, and an entry freeing at each cycle around a new miss

  task automatic order_mshr_round(input int round, input int target, inout int lead[BK_PORTS], inout int near_lead);
    int pushed_before;
    int accepted_before;
    int base;
    int misses;
    int key;
    int trace_from;
    int accept_index;
    int present_index;
    longint host_at;
    longint grant_at;
    longint miss_at;
    longint accepted_at;
    base = ORDER_MSHR_LINE + 512 * round;
    misses = CFG.mshrs + 6 * BK_PORTS;
    key = round % BK_PORTS;
    pushed_before = order_pushed[key];
    accepted_before = order_accept_at[key].size();
    trace_from = host_req_trace.size();
    for (int i = 0; i < misses; i++) begin
      order_push(i % BK_PORTS, request(BK_OP_READ, base + i, 64 * ((i / BK_PORTS) % 4), 64));
      // a store and a read behind some of the misses, which park and replay on the fill
      if (i % 16 == 5) begin
        order_push(i % BK_PORTS, request(BK_OP_WRITE, base + i, 64 * ((i / BK_PORTS) % 4), 64));
        order_push(i % BK_PORTS, request(BK_OP_READ, base + i, 64 * ((i / BK_PORTS) % 4), 64));
      end
    end
    // the first request of the round is the first to be granted
    order_host_request(-1, trace_from, host_at);

    // a new miss, and a store then a read of its sector, presented at the target offset from the first
    // cycle of the first grant's valid (the port's ready decides when it is taken); a late target waits
    // for that grant before it aims
    if (target >= ORDER_NEAR) begin
      order_await(ORDER_GRANT_VALID, host_at, grant_at);
      order_wait_until(grant_at + longint'(target - near_lead));
    end else begin
      order_wait_until(host_at + longint'(host_rt) + longint'(target - lead[key]));
    end
    accept_index  = order_accept_at[key].size();
    present_index = order_present_at[key].size();
    if (order_pushed[key] - pushed_before == accept_index - accepted_before) begin
      order_push(key, request(BK_OP_READ, base + misses + 1, 64 * (round % 4), 64));
      order_push(key, request(BK_OP_WRITE, base + misses + 1, 64 * (round % 4), 64));
      order_push(key, request(BK_OP_READ, base + misses + 1, 64 * (round % 4), 64));
      order_presented_at(key, present_index, miss_at);
      order_accepted(key, accept_index, accepted_at);
      order_await(ORDER_GRANT_VALID, host_at, grant_at);
      order_note(miss_at - grant_at);
      if (target >= ORDER_NEAR) near_lead = order_steer(near_lead, miss_at - grant_at, target);
      else lead[key] = order_steer(lead[key], miss_at - grant_at, target);
      if (tb_trace)
        $display(
            "[%0d] sweep round %0d: new miss presented %0d and accepted %0d cycles from the grant",
            cycle,
            round,
            miss_at - grant_at,
            accepted_at - grant_at
        );
    end else begin
      // the port still holds misses of its own that the block has not taken, so the new one
      // cannot be placed in this round
      order_push(key, request(BK_OP_READ, base + misses + 1, 64 * (round % 4), 64));
    end
    wait_idle(wd_bound);
  endtask

  // each port steers its own early aim, because the ports park different numbers of misses
  task automatic test_order_mshr_sweep(input int first, input int last);
    int lead[BK_PORTS];
    int near_lead;
    int round;
    host_rt = 240;
    near_lead = 1;
    latency_rt = host_rt;
    order_reach.delete();
    for (int port = 0; port < BK_PORTS; port++) lead[port] = 0;
    round = 0;
    for (int target = first; target <= last; target++) begin
      order_mshr_round(round, target, lead, near_lead);
      round++;
    end
    for (int pass = 0; pass < 3; pass++)
      for (int target = first; target <= last; target++) begin
        if (!order_missing(target)) continue;
        order_mshr_round(round, target, lead, near_lead);
        round++;
      end
    order_check_reach("order_mshr_sweep", first, last);
  endtask

  // device-bias misses with the read address channel held and released at each offset

  task automatic order_ar_hold(input bit low);
    @(negedge clk);
    tb_top.g_inst[0].u_mem.ar_hold = low;
  endtask

  task automatic order_dev_pages(input int first, input int count);
    int saved_rt;
    saved_rt = host_rt;
    host_rt  = 4;
    if (!window_on[0]) bias_enable_window(0);
    for (int page = first; page < first + count; page++) bias_flip(0, page, 1);
    host_rt = saved_rt;
  endtask

  task automatic order_restore_pages();
    int saved_rt;
    saved_rt = host_rt;
    host_rt  = 4;
    bias_restore();
    host_rt = saved_rt;
  endtask

  // the release is aimed from the start of the round and measured from the first cycle of AR valid,
  // so that it can also come before that cycle
  task automatic order_ar_round(input int round, input int target, inout int lead);
    int page;
    longint start;
    longint valid_at;
    longint release_at;
    longint beat_at;
    page = ORDER_DEV_PAGE + round % 16;
    // the page's lines leave the cache first, so that every request of the round misses
    bias_walk_start(0, bias_line(page, 0), bias_line(page, 15), 1);
    bias_walk_wait(0);

    start = cycle;
    order_ar_hold(1);
    for (int port = 0; port < BK_PORTS; port++) begin
      int line;
      int sector;
      for (int j = 0; j < 2; j++) begin
        line   = bias_line(page, 4 * port + j);
        sector = (round + j) % 4;
        order_push(port, request(BK_OP_READ, line, 64 * sector, (sector < 3 && (round + port) % 2 == 1) ? 128 : 64));
      end
      line = bias_line(page, 4 * port + 2);
      order_push(port, request(BK_OP_WRITE, line, 64 * (round % 4), 64));
      order_push(port, request(BK_OP_READ, line, 64 * (round % 4), 64));
      order_push(port, request(order_add(line), line, 64 * (round % 4), 64));
      order_push(port, request(BK_OP_READ, line, 0, 256));
    end
    order_wait_until(start + longint'(target - lead));
    order_ar_hold(0);
    release_at = cycle;
    order_await(ORDER_AR, start, valid_at);
    order_note(release_at - valid_at);
    lead = order_steer(lead, release_at - valid_at, target);

    // a second wave around the first R beats, with the address channel held again for a stretch
    order_await(ORDER_R, release_at, beat_at);
    for (int port = 0; port < BK_PORTS; port++) begin
      int line;
      line = bias_line(page, 4 * port + 3);
      order_push(port, request(BK_OP_READ, line, 0, 256));
      order_push(port, request(BK_OP_WRITE, bias_line(page, 4 * port), 64 * ((round + 2) % 4), 64));
      order_push(port, request(BK_OP_READ, bias_line(page, 4 * port), 0, 256));
    end
    order_wait_until(beat_at + longint'(target % 6));
    order_ar_hold(1);
    wait_cycles(longint'(1 + target % 9));
    order_ar_hold(0);
    wait_idle(wd_bound);
  endtask

  task automatic test_order_ar_sweep(input int first, input int last);
    int lead;
    int round;
    order_dev_pages(ORDER_DEV_PAGE, 16);
    order_reach.delete();
    lead  = -6;
    round = 0;
    for (int target = first; target <= last; target++) begin
      order_ar_round(round, target, lead);
      round++;
    end
    for (int target = first; target <= last; target++) begin
      if (!order_missing(target)) continue;
      order_ar_round(round, target, lead);
      round++;
    end
    order_check_reach("order_ar_sweep", first, last);
    order_restore_pages();
    bias_expect_errors(0, 0, 0, 0, "device-bias misses with the read address channel held");
  endtask

  // full-line streaming on all ports while fills arrive at each spacing

  task automatic test_order_stream_sweep(input int rounds);
    host_rt = 120;
    latency_rt = host_rt;
    warm(48);
    order_dev_pages(ORDER_DEV_PAGE, rounds);
    set_traffic(0, BK_PORTS - 2, ENG_RANDOM, flat_out(BASE_LINE, 48, 256));
    for (int round = 0; round < rounds; round++) begin
      int spacing;
      spacing = round % 8;
      for (int j = 0; j < 8; j++) begin
        int line;
        int sector;
        sector = (round + j) % 4;
        if (j % 2 == 0) begin
          line = ORDER_STREAM_LINE + 16 * round + j;
          order_push(BK_PORTS - 1, request(BK_OP_WRITE, line, 64 * sector, 64));
          order_push(BK_PORTS - 1, request(BK_OP_READ, line, 64 * sector, 64));
        end else begin
          line = bias_line(ORDER_DEV_PAGE + round, j);
          order_push(BK_PORTS - 1, request(BK_OP_READ, line, 0, 256));
          order_push(BK_PORTS - 1, request(BK_OP_WRITE, line, 64 * sector, 64));
          order_push(BK_PORTS - 1, request(BK_OP_READ, line, 64 * sector, 64));
        end
        wait_cycles(longint'(spacing + 1));
      end
      wait_port(BK_PORTS - 1, wd_bound);
    end
    stop_traffic();
    wait_idle(wd_bound);
    order_restore_pages();
    bias_expect_errors(0, 0, 0, 0, "fills under streaming reads");
  endtask

  // a bias flip started at each offset around outstanding misses of its page

  // misses to the page from every port, with a store and a read of one sector behind one of them
  function automatic void order_page_misses(input int page, input int round);
    int line;
    line = bias_line(page, round % 13);
    order_push(0, request(BK_OP_READ, line, 64 * (round % 4), 64));
    order_push(1, request(BK_OP_WRITE, bias_line(page, (round + 1) % 16), 0, 256));
    order_push(2, request(BK_OP_READ, bias_line(page, (round + 2) % 16), 0, 256));
    order_push(
        3, request(
        order_add(bias_line(page, (round + 3) % 16)), bias_line(page, (round + 3) % 16), 64 * ((round + 1) % 4), 64));
    order_push(0, request(BK_OP_WRITE, line, 64 * (round % 4), 64));
    order_push(0, request(BK_OP_READ, line, 64 * (round % 4), 64));
  endfunction

  // the misses are pushed a fixed time after the start and the flip command at the target offset from
  // their acceptance, so that the command can also come first
  task automatic order_flip_timed(input int page, input int round, input bit to_device, input int target,
                                  inout int lead, output longint offset);
    longint start;
    longint command_at;
    longint accept_at;
    longint done_cycle;
    int accept_index;
    page_bias[0][page] = to_device ? PAGE_TO_DEVICE : PAGE_TO_HOST;
    start = cycle;
    accept_index = order_accept_at[0].size();
    fork
      begin
        order_wait_until(start + 24);
        order_page_misses(page, round);
      end
      begin
        order_wait_until(start + 24 + longint'(target - lead));
        bias_write(0, 12'h044, {30'd0, to_device, 1'b1});
        command_at = cycle;
        bias_cmd_cycle[0] = cycle;
      end
    join
    order_accepted(0, accept_index, accept_at);
    offset = command_at - accept_at;
    lead   = order_steer(lead, offset, target);

    // requests accepted while the flip runs wait for it and then take the new bias
    order_push(3, request(BK_OP_READ, bias_line(page, 15), 0, 256));
    order_push(3, request(BK_OP_WRITE, bias_line(page, 15), 64 * (target & 3), 64));
    bias_flip_wait(0, page, to_device, done_cycle);
    wait_idle(wd_bound);
  endtask

  // to device bias around host-bias misses of the page, then back around device-bias misses
  task automatic order_flip_round(input int round, input int target, inout int lead_device, inout int lead_host);
    int page;
    longint offset;
    page = ORDER_FLIP_PAGE + round % 4;
    bias_write(0, 12'h040, 32'(page));
    order_flip_timed(page, round, 1, target, lead_device, offset);
    order_note(offset);
    order_flip_timed(page, round + 7, 0, target, lead_host, offset);
    order_note(offset + 1000);
  endtask

  task automatic test_order_flip_sweep(input int first, input int last);
    int lead_device;
    int lead_host;
    int round;
    host_rt = 40;
    mem_latency = 40;
    latency_rt = host_rt;
    bias_enable_window(0);
    order_reach.delete();
    lead_device = 4;
    lead_host = 4;
    round = 0;
    for (int target = first; target <= last; target++) begin
      order_flip_round(round, target, lead_device, lead_host);
      round++;
    end
    for (int target = first; target <= last; target++) begin
      if (!order_missing(target) && !order_missing(target + 1000)) continue;
      order_flip_round(round, target, lead_device, lead_host);
      round++;
    end
    begin
      int reach[int];
      reach = order_reach;
      order_reach.delete();
      foreach (reach[offset]) if (offset < 500) order_reach[offset] = reach[offset];
      order_check_reach("order_flip_sweep to device", first, last);
      order_reach.delete();
      foreach (reach[offset]) if (offset >= 500) order_reach[offset-1000] = reach[offset];
      order_check_reach("order_flip_sweep to host", first, last);
    end
    bias_expect_errors(0, 0, 0, 0, "flips around outstanding misses");
  endtask
