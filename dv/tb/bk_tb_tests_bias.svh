  // device window and bias

  localparam int BIAS_HOST_LINE = BASE_LINE;
  localparam int BIAS_LIMIT = 40000;
  // write-backs older than this are long acknowledged when a flip starts
  localparam longint BIAS_TRACE_SPAN = 20000;

  int bias_trace_checked;
  longint bias_cmd_cycle[AGENTS];

  function automatic int bias_line(input int page, input int line_index);
    return int'({window_base[27:20], 16'(page), 4'(line_index)});
  endfunction

  function automatic int bias_page_of(input logic [BK_LINE_W-1:0] line);
    return int'(line[19:4]);
  endfunction

  function automatic bit bias_in_window(input int inst, input logic [BK_LINE_W-1:0] line);
    return window_on[inst] && line[BK_LINE_W-1:20] == window_base;
  endfunction

  function automatic page_bias_e bias_of(input int inst, input int page);
    if (!page_bias[inst].exists(page)) return PAGE_HOST;
    return page_bias[inst][page];
  endfunction

  // a host request that only host bias allows must not name a line of a device-bias page
  always @(posedge clk) begin
    while (bias_trace_checked < host_req_trace.size()) begin
      host_trace_t entry;
      entry = host_req_trace[bias_trace_checked];
      bias_trace_checked++;
      if (!bias_in_window(entry.agent, entry.line)) continue;
      case (entry.op)
        BK_HREQ_RD_SHARED, BK_HREQ_RD_OWN, BK_HREQ_UPGRADE: begin
          if (entry.op == BK_HREQ_UPGRADE && entry.nodata) begin
            if (entry.mask != 4'hf || entry.txn != BK_TXN_FLIP_BASE + 8'(entry.line[3:0]))
              tb_error($sformatf("agent %0d: no-data upgrade of line 0x%010h with txn %0d mask %b", entry.agent,
                                 entry.line, entry.txn, entry.mask));
            if (bias_of(entry.agent, bias_page_of(entry.line)) != PAGE_TO_DEVICE)
              tb_error($sformatf("agent %0d: no-data upgrade of line 0x%010h with no flip to device bias",
                                 entry.agent, entry.line));
          end else if (bias_of(entry.agent, bias_page_of(entry.line)) == PAGE_DEVICE) begin
            tb_error($sformatf("agent %0d: request opcode %0d to the host for line 0x%010h of a device-bias page",
                               entry.agent, entry.op, entry.line));
          end
        end
        BK_HREQ_RELEASE: begin
          if (entry.mask != 4'hf || entry.txn != BK_TXN_FLIP_BASE + 8'(entry.line[3:0]))
            tb_error($sformatf("agent %0d: release of line 0x%010h with txn %0d mask %b", entry.agent, entry.line,
                               entry.txn, entry.mask));
          if (bias_of(entry.agent, bias_page_of(entry.line)) == PAGE_HOST ||
              bias_of(entry.agent, bias_page_of(entry.line)) == PAGE_DEVICE)
            tb_error($sformatf("agent %0d: release of line 0x%010h with no flip running", entry.agent, entry.line));
        end
        BK_HREQ_WRITEBACK: begin
          if (bias_of(entry.agent, bias_page_of(entry.line)) == PAGE_DEVICE)
            tb_error($sformatf("agent %0d: write-back to the host of line 0x%010h of a device-bias page",
                               entry.agent, entry.line));
        end
        default: ;
      endcase
    end
  end

  // registers

  // flips and walks run in parallel threads, which take turns on the register port
  bit bias_apb_taken[AGENTS];

  task automatic bias_apb(input int inst, input bit write, input logic [11:0] addr, input logic [31:0] data_in,
                          output logic [31:0] data_out, output bit error);
    while (bias_apb_taken[inst]) @(posedge clk);
    bias_apb_taken[inst] = 1;
    apb(inst, write, addr, data_in, data_out, error);
    bias_apb_taken[inst] = 0;
  endtask

  task automatic bias_write(input int inst, input logic [11:0] addr, input logic [31:0] data);
    logic [31:0] unused;
    bit error;
    bias_apb(inst, 1, addr, data, unused, error);
    if (error) tb_error($sformatf("apb %0d: write of 0x%08h to 0x%03h failed", inst, data, addr));
  endtask

  task automatic bias_read(input int inst, input logic [11:0] addr, output logic [31:0] data);
    bit error;
    bias_apb(inst, 0, addr, '0, data, error);
    if (error) tb_error($sformatf("apb %0d: read of 0x%03h failed", inst, addr));
  endtask

  task automatic bias_counter(input int inst, input int index, output longint value);
    logic [31:0] low;
    logic [31:0] high;
    while (bias_apb_taken[inst]) @(posedge clk);
    bias_apb_taken[inst] = 1;
    begin
      bit error;
      apb(inst, 0, 12'(12'h100 + 8 * index), '0, low, error);
      if (error) tb_error($sformatf("apb %0d: read of counter %0d failed", inst, index));
      apb(inst, 0, 12'(12'h104 + 8 * index), '0, high, error);
      if (error) tb_error($sformatf("apb %0d: read of counter %0d failed", inst, index));
    end
    bias_apb_taken[inst] = 0;
    value = longint'({high, low});
  endtask

  task automatic bias_enable_window(input int inst);
    bias_write(inst, 12'h014, 32'(window_base[BK_LINE_W-1:24]));
    bias_write(inst, 12'h010, {window_base[23:20], 27'd0, 1'b1});
    window_on[inst] = 1;
  endtask

  task automatic bias_disable_window(input int inst);
    bias_write(inst, 12'h010, 32'd0);
    window_on[inst] = 0;
  endtask

  // ERR_STATUS must hold exactly the expected codes and ERR_ADDR an address in [first, last]; both are cleared
  task automatic bias_expect_errors(input int inst, input logic [31:0] codes, input longint first, input longint last,
                               input string what);
    logic [31:0] status;
    logic [31:0] low;
    logic [31:0] high;
    longint address;
    bias_read(inst, 12'h050, status);
    bias_read(inst, 12'h054, low);
    bias_read(inst, 12'h058, high);
    address = longint'({high[15:0], low});
    if (status != codes)
      tb_error($sformatf("apb %0d: ERR_STATUS 0x%03h after %s, expected 0x%03h", inst, status, what, codes));
    else if (codes != 0 && (address < first || address > last))
      tb_error($sformatf("apb %0d: ERR_ADDR 0x%012h after %s, expected 0x%012h..0x%012h", inst, address, what,
                         first, last));
    if (status != 0) begin
      bias_write(inst, 12'h050, status);
      bias_write(inst, 12'h064, 32'h1);
    end
  endtask

  task automatic bias_error_count(input int inst, output longint count, output longint counted);
    logic [31:0] value;
    bias_read(inst, 12'h05c, value);
    count = longint'(value);
    bias_counter(inst, 11, counted);
  endtask

  // flips

  task automatic bias_flip_start(input int inst, input int page, input bit to_device);
    page_bias[inst][page] = to_device ? PAGE_TO_DEVICE : PAGE_TO_HOST;
    bias_write(inst, 12'h040, 32'(page));
    bias_write(inst, 12'h044, {30'd0, to_device, 1'b1});
    bias_cmd_cycle[inst] = cycle;
  endtask

  // write-backs of the page that were sent and not yet answered when the last flip command was written
  function automatic int bias_wb_in_flight(input int inst, input int page);
    int count;
    count = 0;
    for (int i = host_req_trace.size() - 1; i >= 0 && host_req_trace[i].cycle + BIAS_TRACE_SPAN > bias_cmd_cycle[inst];
         i--)
    if (host_req_trace[i].agent == inst && host_req_trace[i].op == BK_HREQ_WRITEBACK &&
        bias_in_window(inst, host_req_trace[i].line) && bias_page_of(host_req_trace[i].line) == page &&
        host_req_trace[i].cycle <= bias_cmd_cycle[inst] &&
        host_req_trace[i].cycle + longint'(host_rt) > bias_cmd_cycle[inst])
      count++;
    for (int i = mem_aw_trace[inst].size() - 1; i >= 0 && mem_aw_trace[inst][i].cycle + BIAS_TRACE_SPAN > bias_cmd_cycle[inst];
         i--) begin
      bit answered;
      if (bias_page_of(mem_aw_trace[inst][i].line) != page || mem_aw_trace[inst][i].cycle > bias_cmd_cycle[inst]) continue;
      answered = 0;
      for (int k = 0; k < mem_b_trace[inst].size(); k++)
      if (mem_b_trace[inst][k].id == mem_aw_trace[inst][i].id && mem_b_trace[inst][k].cycle > mem_aw_trace[inst][i].cycle &&
          mem_b_trace[inst][k].cycle <= bias_cmd_cycle[inst])
        answered = 1;
      if (!answered) count++;
    end
    return count;
  endfunction

  task automatic bias_flip_wait(input int inst, input int page, input bit to_device, output longint done_cycle);
    logic [31:0] status;
    longint start;
    start = cycle;
    forever begin
      bias_read(inst, 12'h048, status);
      if (status[1] || cycle - start > BIAS_LIMIT) break;
      wait_cycles(4);
    end
    done_cycle = cycle;
    if (!status[1]) tb_error($sformatf("apb %0d: flip of page 0x%04h not done after %0d cycles", inst, page,
                                       BIAS_LIMIT));
    if (status[0] || status[2])
      tb_error($sformatf("apb %0d: FLIP_STATUS 0x%01h with done set after a flip of page 0x%04h", inst, status,
                         page));
    bias_write(inst, 12'h048, 32'h2);
    bias_read(inst, 12'h048, status);
    if (status[1]) tb_error($sformatf("apb %0d: FLIP_STATUS.done survives its write-one-to-clear", inst));
    bias_read(inst, 12'h008, status);
    if (status[2]) tb_error($sformatf("apb %0d: STATUS.flip_busy set after the flip was done", inst));
    page_bias[inst][page] = to_device ? PAGE_DEVICE : PAGE_HOST;
  endtask

  // lines of the page named by flip messages of the agent since a trace position
  function automatic logic [15:0] bias_flip_lines(input int agent, input int page, input int from,
                                              input bk_hreq_op_e op);
    logic [15:0] lines;
    lines = '0;
    for (int i = from; i < host_req_trace.size(); i++) begin
      host_trace_t entry;
      entry = host_req_trace[i];
      if (entry.agent != agent || entry.line[BK_LINE_W-1:20] != window_base || bias_page_of(entry.line) != page) continue;
      if (entry.op != op || (op == BK_HREQ_UPGRADE && !entry.nodata)) continue;
      if (lines[entry.line[3:0]])
        tb_error($sformatf("agent %0d: flip sends opcode %0d twice for line 0x%010h", agent, op, entry.line));
      lines[entry.line[3:0]] = 1;
    end
    return lines;
  endfunction

  // the flip runs to its end and changes the bias; its messages and ordering are checked
  task automatic bias_flip(input int inst, input int page, input bit to_device);
    longint flips_from;
    longint flips_to;
    longint done_cycle;
    int trace_from;
    int aw_from;
    bit changed;
    changed = (bias_of(inst, page) == PAGE_DEVICE) != to_device;
    bias_counter(inst, 10, flips_from);
    trace_from = host_req_trace.size();
    aw_from = mem_aw_trace[inst].size();
    bias_flip_start(inst, page, to_device);
    bias_flip_wait(inst, page, to_device, done_cycle);
    bias_counter(inst, 10, flips_to);
    if (flips_to != flips_from + (changed ? 1 : 0))
      tb_error($sformatf("apb %0d: flip counter went from %0d to %0d over a flip of page 0x%04h", inst, flips_from,
                         flips_to, page));
    bias_check_flip(inst, page, to_device, changed, trace_from, aw_from);
  endtask

  function automatic void bias_check_flip(input int inst, input int page, input bit to_device,
                                              input bit changed, input int trace_from, input int aw_from);
    logic [15:0] upgrades;
    logic [15:0] releases;
    longint first_flip_message;
    upgrades = bias_flip_lines(inst, page, trace_from, BK_HREQ_UPGRADE);
    releases = bias_flip_lines(inst, page, trace_from, BK_HREQ_RELEASE);
    if (upgrades != ((changed && to_device) ? 16'hffff : 16'h0) ||
        releases != ((changed && !to_device) ? 16'hffff : 16'h0))
      tb_error($sformatf("agent %0d: flip of page 0x%04h to %s sent no-data upgrades %h and releases %h", inst,
                         page, to_device ? "device" : "host", upgrades, releases));
    first_flip_message = -1;
    for (int i = trace_from; i < host_req_trace.size() && first_flip_message < 0; i++)
    if (host_req_trace[i].agent == inst && bias_in_window(inst, host_req_trace[i].line) &&
        bias_page_of(host_req_trace[i].line) == page &&
        ((host_req_trace[i].op == BK_HREQ_UPGRADE && host_req_trace[i].nodata) ||
         host_req_trace[i].op == BK_HREQ_RELEASE))
      first_flip_message = host_req_trace[i].cycle;
    if (first_flip_message < 0) return;

    // host write-backs of the page are acknowledged no sooner than a round trip after they arrive
    for (int i = host_req_trace.size() - 1; i >= 0; i--) begin
      host_trace_t entry;
      entry = host_req_trace[i];
      if (entry.cycle + BIAS_TRACE_SPAN < first_flip_message) break;
      if (entry.agent != inst || entry.op != BK_HREQ_WRITEBACK || entry.cycle >= first_flip_message) continue;
      if (!bias_in_window(inst, entry.line) || bias_page_of(entry.line) != page) continue;
      if (entry.cycle + longint'(host_rt) > first_flip_message)
        tb_error($sformatf(
                 "agent %0d: flip message for page 0x%04h in cycle %0d before the acknowledge of the write-back of line 0x%010h sent in cycle %0d",
                 inst, page, first_flip_message, entry.line, entry.cycle));
    end

    // device write-backs of the page have their response before the first flip message
    for (int i = mem_aw_trace[inst].size() - 1; i >= 0; i--) begin
      mem_trace_t aw_entry;
      longint response;
      aw_entry = mem_aw_trace[inst][i];
      if (aw_entry.cycle + BIAS_TRACE_SPAN < first_flip_message) break;
      if (aw_entry.cycle >= first_flip_message || bias_page_of(aw_entry.line) != page) continue;
      response = -1;
      for (int k = mem_b_trace[inst].size() - 1; k >= 0 && mem_b_trace[inst][k].cycle > aw_entry.cycle; k--)
      if (mem_b_trace[inst][k].id == aw_entry.id) response = mem_b_trace[inst][k].cycle;
      if (response < 0 || response >= first_flip_message)
        tb_error($sformatf(
                 "agent %0d: flip message for page 0x%04h in cycle %0d while the write of line 0x%010h (AW in cycle %0d) had no response",
                 inst, page, first_flip_message, aw_entry.line, aw_entry.cycle));
    end
  endfunction

  task automatic bias_restore();
    int pages[$];
    for (int inst = 0; inst < AGENTS; inst++) begin
      pages.delete();
      for (int page = 0; page < 65536; page++)
      if (page_bias[inst].exists(page) && page_bias[inst][page] != PAGE_HOST) pages.push_back(page);
      foreach (pages[i]) bias_flip(inst, pages[i], 0);
    end
  endtask

  // maintenance

  task automatic bias_walk_start(input int inst, input int first, input int last, input bit flush);
    bias_write(inst, 12'h020, {line_of(first)[23:0], 8'd0});
    bias_write(inst, 12'h024, 32'(line_of(first)[BK_LINE_W-1:24]));
    bias_write(inst, 12'h028, {line_of(last)[23:0], 8'd0});
    bias_write(inst, 12'h02c, 32'(line_of(last)[BK_LINE_W-1:24]));
    bias_write(inst, 12'h030, flush ? 32'h1 : 32'h2);
  endtask

  task automatic bias_walk_wait(input int inst);
    logic [31:0] status;
    longint start;
    start = cycle;
    forever begin
      bias_read(inst, 12'h034, status);
      if (status[1] || cycle - start > BIAS_LIMIT) break;
      wait_cycles(8);
    end
    if (!status[1] || status[2] || status[0])
      tb_error($sformatf("apb %0d: MAINT_STATUS 0x%01h at the end of a walk", inst, status));
    bias_write(inst, 12'h034, 32'h6);
  endtask

  // traffic

  function automatic tb_req_t bias_page_request(input int page, input int read_pct);
    int line;
    int pick;
    int sector;
    int count;
    line = bias_line(page, $urandom_range(15));
    pick = $urandom_range(99);
    sector = $urandom_range(3);
    count = 1 + $urandom_range(3 - sector);
    if (pick < read_pct) return request(BK_OP_READ, line, 64 * sector, 64 * count);
    if (pick < read_pct + (100 - read_pct) / 2) return request(BK_OP_WRITE, line, 64 * sector, 64 * count);
    return request(line[1] ? BK_OP_ADD_INT32 : BK_OP_ADD_FP32, line, 64 * sector, 64 * count);
  endfunction

  task automatic bias_page_traffic(input int inst, input int page, input int count, input int gap);
    for (int i = 0; i < count; i++) begin
      push(inst * BK_PORTS + i % BK_PORTS, bias_page_request(page, 40));
      wait_cycles(longint'(gap));
    end
  endtask

  // reads of enough other lines of the set to push the line out
  function automatic void bias_evict(input int key, input int line, input int offset);
    for (int k = 1; k <= CFG.ways + 4; k++)
    push(key, request(BK_OP_READ, BIAS_HOST_LINE + (line % CFG.sets) + (k + offset) * CFG.sets, 0, 64));
  endfunction

  function automatic int bias_ar_count(input int inst, input int line, input int sector, input int from);
    int count;
    count = 0;
    for (int i = from; i < mem_ar_trace[inst].size(); i++)
    if (mem_ar_trace[inst][i].line == line_of(line) && mem_ar_trace[inst][i].mask[sector]) count++;
    return count;
  endfunction

  function automatic int bias_host_count(input int agent, input int line, input int from);
    int count;
    count = 0;
    for (int i = from; i < host_req_trace.size(); i++)
    if (host_req_trace[i].agent == agent && host_req_trace[i].line == line_of(line) &&
        host_req_trace[i].op inside {BK_HREQ_RD_SHARED, BK_HREQ_RD_OWN, BK_HREQ_UPGRADE})
      count++;
    return count;
  endfunction

  // misses outstanding when the flip starts, and traffic to the page while it runs

  task automatic test_flip_misses();
    bias_enable_window(0);
    for (int round = 0; round < 4; round++) begin
      int page;
      int ar_from;
      longint done_cycle;
      page = 3 + 7 * round;

      for (int k = 0; k < 16; k += 3) push(BK_PORTS + k % 4, request(BK_OP_READ, bias_line(page, k), 0, 256));
      for (int k = 1; k < 16; k += 4) push(k % 4, request(BK_OP_WRITE, bias_line(page, k), 64 * (k % 4), 64));
      wait_idle(wd_bound);

      // to device bias
      for (int k = 0; k < 16; k++) push(k % 4, bias_page_request(page, 50));
      wait_cycles(longint'(20 + 40 * round));
      fork
        bias_flip(0, page, 1);
        bias_page_traffic(0, page, 40, 6);
      join
      ar_from = mem_ar_trace[0].size();
      for (int k = 0; k < 16; k++) push(k % 4, request(BK_OP_READ, bias_line(page, k), 0, 256));
      bias_page_traffic(0, page, 32, 3);
      wait_idle(wd_bound);
      if (mem_ar_trace[0].size() == ar_from)
        tb_error($sformatf("no device memory read after page 0x%04h turned device bias", page));

      // back to host bias, with device misses outstanding
      for (int k = 0; k < 16; k++) push(k % 4, bias_page_request(page, 50));
      wait_cycles(longint'(10 + 30 * round));
      fork
        bias_flip(0, page, 0);
        bias_page_traffic(0, page, 40, 6);
      join
      wait_idle(wd_bound);
      for (int k = 0; k < 16; k++) push(BK_PORTS + k % 4, request(BK_OP_READ, bias_line(page, k), 0, 256));
      bias_page_traffic(0, page, 24, 2);
      wait_idle(wd_bound);
    end
    bias_expect_errors(0, 0, 0, 0, "flips with misses outstanding");
    bias_expect_errors(1, 0, 0, 0, "flips with misses outstanding");
  endtask

  // write-backs of the page in flight when the flip starts, in each direction, then a host snoop
  task automatic test_flip_host_wb();
    int host_in_flight;
    int device_in_flight;
    mem_b_latency = 400;
    host_in_flight = 0;
    device_in_flight = 0;
    bias_enable_window(0);
    for (int round = 0; round < 4; round++) begin
      int page;
      page = 40 + round;

      // host write-backs in flight at the flip to device bias
      for (int k = 0; k < 16; k++) push(k % 4, request(BK_OP_WRITE, bias_line(page, k), 0, 256));
      wait_idle(wd_bound);
      for (int k = 0; k < 16; k += 2) bias_evict(k % 4, bias_line(page, k), 0);
      wait_cycles(longint'(host_rt - 20 + 30 * round));
      bias_flip(0, page, 1);
      host_in_flight += bias_wb_in_flight(0, page);
      wait_idle(wd_bound);

      // device write-backs in flight at the flip to host bias
      for (int k = 0; k < 16; k++) push(k % 4, request(BK_OP_WRITE, bias_line(page, k), 0, 256));
      wait_idle(wd_bound);
      for (int k = 1; k < 16; k += 2) bias_evict(k % 4, bias_line(page, k), 32);
      wait_cycles(longint'(host_rt - 20 + 30 * round));
      bias_flip(0, page, 0);
      device_in_flight += bias_wb_in_flight(0, page);

      // the host may snoop the page at once, and nothing of it is pending at the block
      for (int k = 0; k < 16; k++)
      third_q.push_back('{op: (k % 2 == 0) ? THIRD_SNOOP_INV : THIRD_SNOOP_SHARED, line: line_of(
                        bias_line(page, k)), mask: 4'hf, broadcast: 1'b1, write: 1'b0});
      wait_idle(wd_bound);
      for (int k = 0; k < 16; k++) push(BK_PORTS + k % 4, request(BK_OP_READ, bias_line(page, k), 0, 256));
      wait_idle(wd_bound);
    end
    $display("write-backs in flight at the flip commands: %0d to the host, %0d to device memory", host_in_flight,
             device_in_flight);
    if (host_in_flight == 0 || device_in_flight == 0) tb_error("no flip started with write-backs of its page in flight");
    bias_expect_errors(0, 0, 0, 0, "flips with write-backs in flight");
    mem_b_latency = 120;
  endtask

  task automatic bias_raw_snoop(input int inst, input int line, input bk_snp_op_e op, input logic [3:0] mask);
    bk_snp_t message;
    bk_srsp_flit_t answer;
    longint snoops_before;
    longint snoops_after;
    bias_counter(inst, 7, snoops_before);
    message = '0;
    message.agent = BK_AGENT_W'(inst);
    message.op = op;
    message.line = line_of(line);
    message.mask = mask;
    raw_snoop_rsp[inst].delete();
    raw_snoop_q[inst].push_back(message);
    while (raw_snoop_q[inst].size() != 0) @(posedge clk);
    wait_idle(wd_bound);
    if (raw_snoop_rsp[inst].size() != 1) begin
      tb_error($sformatf("agent %0d: %0d answers to a snoop of device-bias line 0x%010h", inst,
                         raw_snoop_rsp[inst].size(), line));
      return;
    end
    answer = raw_snoop_rsp[inst].pop_front();
    if (!answer.error || answer.mask != mask || answer.kept_s != 0 || answer.datamask != 0 || answer.wbpend != 0)
      tb_error($sformatf("agent %0d: snoop of device-bias line 0x%010h answered with error %0d mask %b kept %b data %b pending %b",
                         inst, line, answer.error, answer.mask, answer.kept_s, answer.datamask, answer.wbpend));
    bias_expect_errors(inst, 32'h1 << 5, {line_of(line), 8'h00}, {line_of(line), 8'h00}, "snoop of a device-bias line");
    bias_counter(inst, 7, snoops_after);
    if (snoops_after != snoops_before + 1)
      tb_error($sformatf("agent %0d: snoop counter moved by %0d over one snoop", inst, snoops_after - snoops_before));
  endtask

  // the host keeps device-bias sectors for their owner and answers the other instance with an error grant
  task automatic test_flip_device_owner();
    bias_enable_window(0);
    bias_enable_window(1);
    eng_err_ok[BK_PORTS] = 1;
    for (int round = 0; round < 3; round++) begin
      int page;
      int line;
      longint snoops_before;
      longint errors_before;
      longint flips_before;
      longint flips_after;
      longint done_cycle;
      int trace_from;
      page = 60 + round;
      line = bias_line(page, 1 + round);

      // the other instance holds the sector when the owner flips
      push(BK_PORTS + 1, request(BK_OP_READ, line, 64, 64));
      wait_idle(wd_bound);
      bias_flip(0, page, 1);
      snoops_before = host_snoops[0];
      push(1, request(BK_OP_WRITE, line, 64, 64));
      wait_idle(wd_bound);
      errors_before = eng_err_rsp[BK_PORTS];
      push(BK_PORTS, request(BK_OP_READ, line, 64, 64));
      wait_idle(wd_bound);
      if (eng_err_rsp[BK_PORTS] != errors_before + 1)
        tb_error($sformatf("instance 1 read of device-bias line 0x%010h got %0d error beats, expected 1", line,
                           eng_err_rsp[BK_PORTS] - errors_before));
      if (host_snoops[0] != snoops_before)
        tb_error($sformatf("the owner of device-bias page 0x%04h was snooped", page));
      bias_expect_errors(1, 32'h1 << 6, {line_of(line), 8'h00}, {line_of(line), 8'h00}, "error grant");
      bias_expect_errors(0, 0, 0, 0, "error grant to the other instance");

      // a snoop the host must not send, to a clean device-bias line of the owner
      push(2, request(BK_OP_READ, bias_line(page, 10), 0, 256));
      wait_idle(wd_bound);
      bias_raw_snoop(0, bias_line(page, 10), (round % 2 == 0) ? BK_SNP_INV : BK_SNP_SHARED, 4'(4'b0101 << round % 2));
      push(3, request(BK_OP_READ, bias_line(page, 10), 0, 256));
      wait_idle(wd_bound);

      // a flip to device bias of the same page on the other instance is answered with error grants
      bias_counter(1, 10, flips_before);
      trace_from = host_req_trace.size();
      bias_flip_start(1, page, 1);
      bias_flip_wait(1, page, 1, done_cycle);
      page_bias[1][page] = PAGE_HOST;
      bias_counter(1, 10, flips_after);
      if (flips_after != flips_before)
        tb_error($sformatf("instance 1 counted a flip of page 0x%04h that the host refused", page));
      if (bias_flip_lines(1, page, trace_from, BK_HREQ_RELEASE) != 0)
        tb_error($sformatf("instance 1 released lines of page 0x%04h that were never granted", page));
      bias_expect_errors(1, 32'h1 << 6, {line_of(bias_line(page, 0)), 8'h00}, {line_of(bias_line(page, 15)), 8'hff},
                    "flip answered with error grants");
      push(BK_PORTS, request(BK_OP_READ, bias_line(page, 0), 0, 64));
      wait_idle(wd_bound);
      bias_expect_errors(1, 32'h1 << 6, {line_of(bias_line(page, 0)), 8'h00}, {line_of(bias_line(page, 0)), 8'h00},
                    "read of a page the refused flip left in host bias");

      // released at the flip back, so the other instance reads the owner's data
      bias_flip(0, page, 0);
      errors_before = eng_err_rsp[BK_PORTS];
      push(BK_PORTS, request(BK_OP_READ, line, 0, 256));
      push(BK_PORTS + 1, request(BK_OP_READ, line, 64, 64));
      wait_idle(wd_bound);
      if (eng_err_rsp[BK_PORTS] != errors_before)
        tb_error($sformatf("instance 1 read of line 0x%010h failed after the release", line));
      bias_expect_errors(1, 0, 0, 0, "reads after the release");
    end

    // release race: the host takes the release before another agent's flip
    for (int round = 0; round < 3; round++) begin
      int page;
      int last_release;
      longint done_cycle;
      longint flips_from;
      longint flips_to;
      int trace_from;
      page = 70 + round;
      bias_flip(1, page, 1);
      for (int k = 0; k < 16; k++) push(BK_PORTS + k % 4, request(BK_OP_WRITE, bias_line(page, k), 64 * (k % 4), 64));
      wait_idle(wd_bound);
      trace_from = host_req_trace.size();
      bias_flip_start(1, page, 0);
      bias_flip_wait(1, page, 0, done_cycle);
      bias_check_flip(1, page, 0, 1, trace_from, 0);
      last_release = -1;
      for (int i = trace_from; i < host_req_trace.size(); i++)
      if (host_req_trace[i].agent == 1 && host_req_trace[i].op == BK_HREQ_RELEASE)
        last_release = int'(host_req_trace[i].cycle);
      if (last_release >= 0 && done_cycle < longint'(last_release) + longint'(host_rt))
        tb_error($sformatf("instance 1 flip done in cycle %0d before the acknowledge of its release of cycle %0d",
                           done_cycle, last_release));
      bias_counter(0, 10, flips_from);
      bias_flip(0, page, 1);
      for (int k = 0; k < 16; k++) push(k % 4, request(BK_OP_READ, bias_line(page, k), 0, 256));
      wait_idle(wd_bound);
      bias_expect_errors(0, 0, 0, 0, "flip after the other instance released the page");
      bias_flip(0, page, 0);
    end
    bias_expect_errors(0, 0, 0, 0, "device-bias ownership");
    bias_expect_errors(1, 0, 0, 0, "device-bias ownership");
  endtask

  // the newest data reaches device memory before the no-data grant, and a release waits for its write responses
  task automatic test_flip_device_data();
    longint pending_before;
    bias_enable_window(0);
    pending_before = host_wbpend_seen[1];
    // a slow request channel widens the time a write-back spends between the block and the host
    host_req_stall_pct = 50;
    for (int round = 0; round < 24; round++) begin
      int page;
      int line;
      longint done_cycle;
      int trace_from;
      page = 80 + round;
      line = bias_line(page, 0);

      // the other instance's dirty copy is on its way as a write-back when the host snoops it
      push(BK_PORTS + 1, request(BK_OP_WRITE, line, 0, 256));
      push(BK_PORTS + 2, request(BK_OP_WRITE, bias_line(page, 15), 64, 64));
      wait_idle(wd_bound);
      trace_from = host_req_trace.size();
      bias_flip_start(0, page, 1);
      wait_cycles(longint'(4 * round));
      bias_evict(BK_PORTS + round % 4, line, 0);
      bias_flip_wait(0, page, 1, done_cycle);
      bias_check_flip(0, page, 1, 1, trace_from, 0);
      for (int k = 0; k < 16; k++) push(k % 4, request(BK_OP_READ, bias_line(page, k), 0, 256));
      wait_idle(wd_bound);
      bias_flip(0, page, 0);
      wait_idle(wd_bound);
    end
    $display("the other instance answered %0d snooped sectors with write-back pending", host_wbpend_seen[1] -
                                                                                        pending_before);
    if (host_wbpend_seen[1] == pending_before)
      tb_error("no flip to device bias met a write-back of the other instance in flight");
    host_req_stall_pct = 0;

    // the release waits for the write response of the page's dirty data
    mem_b_latency = 500;
    for (int round = 0; round < 3; round++) begin
      int page;
      int line;
      int trace_from;
      int aw_from;
      longint done_cycle;
      page = 130 + round;
      line = bias_line(page, 3 + round);
      defer_q.push_back('{agent: 1, line: line_of(line), cycles: 6000});
      push(BK_PORTS, request(BK_OP_READ, line, 64, 64));
      wait_cycles(20);
      bias_flip(0, page, 1);
      push(0, request(BK_OP_WRITE, line, 64, 64));
      push(1, request(BK_OP_ADD_INT32, line | 2, 0, 256));
      wait_port(0, wd_bound);
      wait_port(1, wd_bound);
      trace_from = host_req_trace.size();
      aw_from = mem_aw_trace[0].size();
      bias_flip_start(0, page, 0);
      bias_flip_wait(0, page, 0, done_cycle);
      bias_check_flip(0, page, 0, 1, trace_from, aw_from);
      if (mem_aw_trace[0].size() == aw_from)
        tb_error($sformatf("flip of page 0x%04h to host bias wrote no dirty data to device memory", page));
      wait_idle(2 * wd_bound);
      push(BK_PORTS + 1, request(BK_OP_READ, line, 0, 256));
      wait_idle(wd_bound);
    end
    mem_b_latency = 120;
    bias_expect_errors(0, 0, 0, 0, "flips with dirty device data");
    bias_expect_errors(1, 0, 0, 0, "flips with dirty device data");
  endtask

  // flips racing host snoops, a maintenance walk over the page and engine traffic to it
  task automatic test_flip_race();
    eng_cfg_t config_new;
    int page;
    int flips;
    longint flips_from;
    longint flips_to;
    page = 100;
    bias_enable_window(0);
    bias_counter(0, 10, flips_from);
    config_new = traffic();
    config_new.base_line = bias_line(page, 0);
    config_new.lines = 32;
    config_new.hot_lines = 0;
    config_new.max_outstanding = 6;
    set_traffic(0, BK_PORTS - 1, ENG_RANDOM, config_new);
    config_new.base_line = bias_line(page + 1, 0);
    config_new.lines = 16;
    set_traffic(BK_PORTS, ENGINES - 1, ENG_RANDOM, config_new);
    host_third_base_line = bias_line(page, 0);
    host_third_lines = 32;
    host_third_permille = 40;
    flips = 0;
    for (int round = 0; round < 8; round++) begin
      bit to_device;
      to_device = (round % 2 == 0);
      wait_cycles(longint'(200 + $urandom_range(600)));
      fork
        begin
          bias_flip_start(0, page, to_device);
          begin
            longint done_cycle;
            bias_flip_wait(0, page, to_device, done_cycle);
          end
        end
        begin
          wait_cycles(longint'($urandom_range(60)));
          bias_walk_start(0, bias_line(page, 0) - 3, bias_line(page, 15) + 5, 1);
          bias_walk_wait(0);
        end
      join
      flips++;
    end
    stop_traffic();
    host_third_permille = 0;
    wait_idle(wd_bound);
    bias_walk_start(0, bias_line(page, 0), bias_line(page + 1, 15), 0);
    bias_walk_wait(0);
    bias_counter(0, 10, flips_to);
    if (flips_to != flips_from + longint'(flips))
      tb_error($sformatf("flip counter moved by %0d over %0d flips", flips_to - flips_from, flips));
    bias_expect_errors(0, 0, 0, 0, "flips racing snoops and maintenance");
    bias_expect_errors(1, 0, 0, 0, "flips racing snoops and maintenance");
    host_third_base_line = BASE_LINE;
    host_third_lines = CFG.sets / 2;
  endtask

  // flip commands while a flip is busy and while the window is disabled
  task automatic test_flip_refused();
    logic [31:0] status;
    longint flips_from;
    longint flips_to;
    longint done_cycle;
    int page;
    int other;
    int trace_from;
    page = 110;
    other = 111;
    bias_enable_window(0);
    bias_write(0, 12'h060, 32'hf);
    bias_counter(0, 10, flips_from);

    // a second command while the first waits for a slow miss
    host_rt = 2000;
    for (int k = 0; k < 4; k++) push(k, request(BK_OP_READ, bias_line(page, k), 0, 64));
    wait_cycles(50);
    bias_flip_start(0, page, 1);
    wait_cycles(40);
    bias_read(0, 12'h048, status);
    if (status[0] != 1 || status[1] != 0)
      tb_error($sformatf("apb 0: FLIP_STATUS 0x%01h while the flip waits for a miss", status));
    bias_read(0, 12'h008, status);
    if (!status[2]) tb_error("apb 0: STATUS.flip_busy clear while the flip waits for a miss");
    bias_write(0, 12'h040, 32'(other));
    bias_write(0, 12'h044, 32'h3);
    bias_read(0, 12'h048, status);
    if (status[2:0] != 3'b101)
      tb_error($sformatf("apb 0: FLIP_STATUS 0x%01h after a command while busy", status));
    bias_read(0, 12'h064, status);
    if (!status[3] || status[2]) tb_error($sformatf("apb 0: IRQ_STATUS 0x%01h after a refused flip", status));
    if (!irq_level[0]) tb_error("irq low after a refused flip with its interrupt enabled");
    bias_expect_errors(0, 32'h1 << 9, 0, 0, "flip command while busy");
    bias_write(0, 12'h048, 32'h4);
    bias_write(0, 12'h064, 32'hf);
    bias_read(0, 12'h048, status);
    if (status[2]) tb_error("apb 0: FLIP_STATUS.refused survives its write-one-to-clear");
    bias_flip_wait(0, page, 1, done_cycle);
    host_rt = 200;
    bias_read(0, 12'h064, status);
    if (!status[2]) tb_error($sformatf("apb 0: IRQ_STATUS 0x%01h after a flip was done", status));
    bias_write(0, 12'h064, 32'hf);
    bias_counter(0, 10, flips_to);
    if (flips_to != flips_from + 1) tb_error($sformatf("flip counter moved by %0d over one flip and one refusal",
                                               flips_to - flips_from));

    // the refused page kept host bias and the flipped one has device bias
    trace_from = host_req_trace.size();
    push(0, request(BK_OP_READ, bias_line(other, 2), 0, 64));
    push(1, request(BK_OP_READ, bias_line(page, 9), 0, 64));
    wait_idle(wd_bound);
    if (bias_host_count(0, bias_line(other, 2), trace_from) != 1)
      tb_error($sformatf("page 0x%04h of a refused flip did not keep host bias", other));
    if (bias_ar_count(0, bias_line(page, 9), 0, 0) == 0)
      tb_error($sformatf("page 0x%04h was not read from device memory after its flip", page));

    // a flip to the bias a page already has
    bias_counter(0, 10, flips_from);
    bias_flip(0, page, 1);
    bias_flip(0, other, 0);
    bias_counter(0, 10, flips_to);
    if (flips_to != flips_from) tb_error("flip counter moved over flips that changed no bias");
    bias_flip(0, page, 0);

    // with the window disabled
    for (int inst = 0; inst < AGENTS; inst++) begin
      if (inst == 0) bias_disable_window(0);
      trace_from = host_req_trace.size();
      bias_write(inst, 12'h040, 32'(page));
      bias_write(inst, 12'h044, 32'h3);
      bias_read(inst, 12'h048, status);
      if (status[2:0] != 3'b100)
        tb_error($sformatf("apb %0d: FLIP_STATUS 0x%01h after a command with the window disabled", inst, status));
      bias_expect_errors(inst, 32'h1 << 9, 0, 0, "flip command with the window disabled");
      bias_write(inst, 12'h048, 32'h4);
      wait_cycles(400);
      foreach (host_req_trace[i])
      if (i >= trace_from && host_req_trace[i].agent == inst)
        tb_error($sformatf("agent %0d sent a host request after a refused flip", inst));
    end
    bias_write(0, 12'h060, 32'h0);
  endtask

  // reset clears the bias table; the first accesses after initialization run under host bias
  task automatic bias_reset(input int flip_page, input int early_page);
    @(negedge clk);
    rst_n = 1'b0;
    bk_dpi_resync();
    for (int key = 0; key < ENGINES; key++) begin
      first_ready_cycle[key] = -1;
      dir_q[key].delete();
    end
    third_q.delete();
    for (int inst = 0; inst < AGENTS; inst++) begin
      page_bias[inst].delete();
      window_on[inst] = 0;
    end
    push(0, request(BK_OP_READ, bias_line(early_page, 0), 0, 64));
    push(1, request(BK_OP_WRITE, bias_line(early_page, 1), 64, 64));
    push(2, request(BK_OP_READ, bias_line(flip_page, 0), 0, 256));
    wait_cycles(10);
    @(negedge clk);
    rst_n = 1'b1;
    apb_q[0].push_back('{write: 1'b0, addr: 12'h008, data: '0});
    apb_q[0].push_back('{write: 1'b1, addr: 12'h014, data: 32'(window_base[BK_LINE_W-1:24])});
    apb_q[0].push_back('{write: 1'b1, addr: 12'h010, data: {window_base[23:20], 27'd0, 1'b1}});
    apb_q[0].push_back('{write: 1'b1, addr: 12'h040, data: 32'(flip_page)});
    apb_q[0].push_back('{write: 1'b1, addr: 12'h044, data: 32'h3});
    page_bias[0][flip_page] = PAGE_TO_DEVICE;
    window_on[0] = 1;
    while (init_busy) @(posedge clk);
    while (apb_q[0].size() != 0) @(posedge clk);
    begin
      apb_rsp_t result;
      result = apb_result[0].pop_front();
      if (result.error || result.data[0])
        tb_error($sformatf("STATUS read during initialization returned 0x%08h", result.data));
      while (apb_result[0].size() != 0) begin
        result = apb_result[0].pop_front();
        if (result.error) tb_error("register write queued during initialization failed");
      end
    end
  endtask

  task automatic test_bias_init();
    int pages;
    int trace_from;
    longint done_cycle;
    if (!$value$plusargs("pages=%d", pages)) pages = 1024;
    bias_enable_window(0);

    // every page starts in host bias
    trace_from = host_req_trace.size();
    for (int i = 0; i < pages; i++) begin
      int page;
      page = (i == pages - 1) ? 65535 : i * (65536 / pages) + (i % 7);
      push(i % 4, request(BK_OP_READ, bias_line(page, i % 16), 64 * (i % 4), 64));
    end
    wait_idle(wd_bound + 4 * longint'(pages));
    if (mem_ar_trace[0].size() != 0) tb_error("device memory read before any flip");
    if (host_req_trace.size() - trace_from < pages)
      tb_error($sformatf("%0d reads of distinct pages sent %0d host requests", pages,
                         host_req_trace.size() - trace_from));

    for (int round = 0; round < 3; round++) begin
      int page;
      int fresh;
      int busy;
      int ar_from;
      page = 200 + round;
      fresh = 300 + round;
      busy = 400 + round;

      // a device-bias page with dirty lines is lost by the reset, and so is a flip that is still busy
      bias_flip(0, page, 1);
      for (int k = 0; k < 16; k++) push(k % 4, request(BK_OP_WRITE, bias_line(page, k), 0, 128));
      if (round > 0) begin
        push(BK_PORTS - 1, request(BK_OP_READ, bias_line(busy, 3), 0, 64));
        wait_cycles(longint'(20 + 100 * round));
        bias_flip_start(0, busy, 1);
      end
      wait_cycles(longint'(50 * round));
      trace_from = host_req_trace.size();
      ar_from = mem_ar_trace[0].size();
      bias_reset(fresh, page);
      push(0, request(BK_OP_READ, bias_line(busy, 3), 64, 64));
      push(0, request(BK_OP_READ, bias_line(page, 0), 0, 64));
      push(1, request(BK_OP_WRITE, bias_line(page, 1), 64, 64));
      push(2, request(BK_OP_READ, bias_line(fresh, 0), 0, 256));
      push(3, request(BK_OP_WRITE, bias_line(fresh, 5), 0, 64));
      bias_flip_wait(0, fresh, 1, done_cycle);
      for (int k = 0; k < 16; k++) push(k % 4, request(BK_OP_READ, bias_line(fresh, k), 0, 256));
      wait_idle(wd_bound);
      if (bias_host_count(0, bias_line(page, 0), trace_from) == 0 ||
          bias_host_count(0, bias_line(page, 1), trace_from) == 0)
        tb_error($sformatf("page 0x%04h flipped before the reset was not in host bias after it", page));
      if (bias_host_count(0, bias_line(busy, 3), trace_from) == 0)
        tb_error($sformatf("page 0x%04h of a flip cut by the reset was not in host bias after it", busy));
      if (bias_ar_count(0, bias_line(fresh, 7), 0, ar_from) == 0)
        tb_error($sformatf("page 0x%04h flipped right after initialization was not read from device memory",
                           fresh));
      bias_flip(0, fresh, 0);
    end
    bias_expect_errors(0, 0, 0, 0, "bias table initialization");
  endtask

  // read and write errors of device memory, and responses with no transaction outstanding
  task automatic test_axi_err();
    longint count_before;
    longint counted_before;
    longint count_after;
    longint counted_after;
    longint fills_before;
    longint fills_after;
    longint writes_before;
    longint writes_after;
    longint injected_before;
    longint dirty_before;
    longint okay_before;
    longint errors_before[BK_PORTS];
    int line;
    int ar_from;
    logic [31:0] status;
    eng_cfg_t config_new;
    bias_enable_window(0);
    bias_write(0, 12'h060, 32'h1);
    for (int page = 120; page < 124; page++) bias_flip(0, page, 1);
    for (int port = 0; port < BK_PORTS; port++) eng_err_ok[port] = 1;

    // a failed sector fails its request, is recorded once and stays invalid
    for (int round = 0; round < 4; round++) begin
      line = bias_line(120, 1 + round);
      bias_error_count(0, count_before, counted_before);
      bias_counter(0, 3, fills_before);
      okay_before = mem_r_okay[0];
      for (int port = 0; port < BK_PORTS; port++) errors_before[port] = eng_err_rsp[port];
      mem_fail_read[0].push_back(longint'({line_of(line), 2'(round), 6'd0}));
      push(0, request(BK_OP_READ, line, 64 * round, 64));
      wait_idle(wd_bound);
      if (eng_err_rsp[0] != errors_before[0] + 1)
        tb_error($sformatf("read error on sector %0d of line 0x%010h gave %0d error beats", round, line,
                           eng_err_rsp[0] - errors_before[0]));
      bias_expect_errors(0, 32'h1 << 7, {line_of(line), 8'h00}, {line_of(line), 8'h00}, "read error");
      bias_error_count(0, count_after, counted_after);
      if (count_after != count_before + 1 || counted_after != counted_before + 1)
        tb_error($sformatf("one read error moved ERR_COUNT by %0d and the error counter by %0d",
                           count_after - count_before, counted_after - counted_before));
      bias_counter(0, 3, fills_after);
      if (fills_after != fills_before || mem_r_okay[0] != okay_before)
        tb_error($sformatf("memory fill counter moved by %0d over a failed beat", fills_after - fills_before));
      ar_from = mem_ar_trace[0].size();
      push(3, request(BK_OP_READ, line, 64 * round, 64));
      wait_idle(wd_bound);
      if (bias_ar_count(0, line, round, ar_from) != 1)
        tb_error($sformatf("sector %0d of line 0x%010h was not read again after its error", round, line));
      if (eng_err_rsp[3] != errors_before[3]) tb_error("read of a sector after its error failed again");
    end

    // requests behind a failed fill: the primary fails, the others fail or miss again, and one error is recorded
    for (int round = 0; round < 4; round++) begin
      line = bias_line(120, 8 + round);
      bias_error_count(0, count_before, counted_before);
      bias_counter(0, 3, fills_before);
      okay_before = mem_r_okay[0];
      for (int port = 0; port < BK_PORTS; port++) errors_before[port] = eng_err_rsp[port];
      mem_fail_read[0].push_back(longint'({line_of(line), 2'(round), 6'd0}));
      push(0, request(BK_OP_READ, line, 0, 256));
      wait_cycles(longint'(10 + 20 * round));
      push(1, request(BK_OP_READ, line, 64 * round, 64));
      push(2, request(BK_OP_WRITE, line, 64 * round, 64));
      push(3, request(line[1] ? BK_OP_ADD_INT32 : BK_OP_ADD_FP32, line, 0, 256));
      wait_idle(wd_bound);
      if (eng_err_rsp[0] != errors_before[0] + 1)
        tb_error($sformatf("read error on sector %0d of a full-line read of line 0x%010h gave %0d error beats", round,
                           line, eng_err_rsp[0] - errors_before[0]));
      if (eng_err_rsp[1] != errors_before[1] + 1 || eng_err_rsp[2] != errors_before[2] + 1 ||
          eng_err_rsp[3] != errors_before[3] + 1)
        tb_error($sformatf("requests waiting for failed sector %0d of line 0x%010h got %0d, %0d and %0d ERR beats, expected 1 each",
                           round, line, eng_err_rsp[1] - errors_before[1], eng_err_rsp[2] - errors_before[2],
                           eng_err_rsp[3] - errors_before[3]));
      bias_expect_errors(0, 32'h1 << 7, {line_of(line), 8'h00}, {line_of(line), 8'h00}, "read error");
      bias_error_count(0, count_after, counted_after);
      if (count_after != count_before + 1 || counted_after != counted_before + 1)
        tb_error($sformatf("one read error moved ERR_COUNT by %0d and the error counter by %0d",
                           count_after - count_before, counted_after - counted_before));
      bias_counter(0, 3, fills_after);
      if (fills_after - fills_before != mem_r_okay[0] - okay_before)
        tb_error($sformatf("memory fill counter moved by %0d for %0d good beats", fills_after - fills_before,
                           mem_r_okay[0] - okay_before));
      push(1, request(BK_OP_READ, line, 0, 256));
      wait_idle(wd_bound);
    end

    // an error on a beat the block drops is ignored
    for (int round = 0; round < 2; round++) begin
      line = bias_line(121, 2 + round);
      push(0, request(BK_OP_WRITE, line, 64, 128));
      wait_idle(wd_bound);
      mem_fail_read[0].push_back(longint'({line_of(line), 2'(1 + round), 6'd0}));
      errors_before[1] = eng_err_rsp[1];
      push(1, request(BK_OP_READ, line, 0, 256));
      wait_idle(wd_bound);
      if (mem_fail_read[0].size() != 0) begin
        $display("line 0x%010h was read without the sectors between its missing ones", line);
        mem_fail_read[0].delete();
      end
      if (eng_err_rsp[1] != errors_before[1])
        tb_error($sformatf("an error on a dropped beat of line 0x%010h failed the read", line));
      bias_expect_errors(0, 0, 0, 0, "error on a dropped beat");
    end

    // a write error is recorded with the line
    for (int round = 0; round < 3; round++) begin
      line = bias_line(122, 4 + round);
      bias_error_count(0, count_before, counted_before);
      bias_counter(0, 5, writes_before);
      dirty_before = mem_w_dirty[0];
      push(0, request(BK_OP_WRITE, line, 0, 64 * (round + 1)));
      wait_idle(wd_bound);
      mem_fail_write[0].push_back(longint'(line_of(line)));
      bias_evict(1, line, 0);
      wait_idle(wd_bound);
      wait_cycles(longint'(mem_b_latency + 100));
      if (mem_fail_write[0].size() != 0) begin
        tb_error($sformatf("line 0x%010h was not written back after its eviction", line));
        mem_fail_write[0].delete();
      end
      bias_expect_errors(0, 32'h1 << 8, {line_of(line), 8'h00}, {line_of(line), 8'h00}, "write error");
      bias_error_count(0, count_after, counted_after);
      if (count_after != count_before + 1 || counted_after != counted_before + 1)
        tb_error($sformatf("one write error moved ERR_COUNT by %0d and the error counter by %0d",
                           count_after - count_before, counted_after - counted_before));
      bias_counter(0, 5, writes_after);
      if (writes_after - writes_before != mem_w_dirty[0] - dirty_before || mem_w_dirty[0] - dirty_before != round + 1)
        tb_error($sformatf("memory write-back counter moved by %0d for %0d dirty beats (%0d sectors written)",
                           writes_after - writes_before, mem_w_dirty[0] - dirty_before, round + 1));
      push(2, request(BK_OP_READ, line, 0, 256));
      wait_idle(wd_bound);
    end

    // responses for ids with nothing outstanding
    for (int round = 0; round < 2; round++) begin
      wait_idle(wd_bound);
      wait_cycles(200);
      if (round == 0) mem_stray_r[0] = 1;
      else mem_stray_b[0] = 1;
      wait_cycles(50);
      bias_expect_errors(0, 32'h1 << 10, 0, 0, round == 0 ? "R beat with an idle id" : "B with an idle id");
      for (int k = 0; k < 8; k++) push(k % 4, request(BK_OP_READ, bias_line(123, k), 0, 256));
      wait_idle(wd_bound);
      bias_expect_errors(0, 0, 0, 0, "reads after a response with an idle id");
    end

    // random errors under traffic, each one recorded and counted
    bias_error_count(0, count_before, counted_before);
    injected_before = mem_errors_injected[0];
    config_new = traffic();
    config_new.base_line = bias_line(120, 0);
    config_new.lines = 64;
    config_new.hot_lines = 0;
    config_new.full_line_pct = 0;
    config_new.random_len_pct = 0;
    config_new.max_outstanding = 8;
    mem_err_pct = 4;
    set_traffic(0, BK_PORTS - 1, ENG_RANDOM, config_new);
    for (int k = 0; k < 8; k++) begin
      wait_cycles(run_cycles / 8);
      bias_walk_start(0, bias_line(120, 0), bias_line(123, 15), 1);
      bias_walk_wait(0);
    end
    stop_traffic();
    wait_idle(wd_bound);
    wait_cycles(longint'(mem_b_latency + 100));
    mem_err_pct = 0;
    bias_error_count(0, count_after, counted_after);
    if (count_after - count_before != mem_errors_injected[0] - injected_before || counted_after != count_after)
      tb_error($sformatf("%0d injected errors moved ERR_COUNT by %0d, error counter %0d, ERR_COUNT %0d",
                         mem_errors_injected[0] - injected_before, count_after - count_before, counted_after,
                         count_after));
    $display("random device memory errors: %0d injected, %0d recorded", mem_errors_injected[0] - injected_before,
             count_after - count_before);
    bias_read(0, 12'h050, status);
    if (status & ~((32'h1 << 7) | (32'h1 << 8))) tb_error($sformatf("ERR_STATUS 0x%03h after AXI errors", status));
    if (mem_errors_injected[0] - injected_before == 0) tb_error("no random device memory error was injected");
    bias_write(0, 12'h050, status);
    bias_write(0, 12'h060, 32'h0);
    bias_write(0, 12'h064, 32'hf);
    for (int port = 0; port < BK_PORTS; port++) eng_err_ok[port] = 0;
    bias_restore();
  endtask

  // device-bias misses with the 120-cycle memory, one new line a request
  task automatic test_perf_miss_dev(input bit stores);
    int pages;
    int lines[$];
    longint sectors;
    longint completed;
    longint fills_before;
    longint fills_after;
    longint okay_before;
    longint open_sum;
    longint stalled;
    longint idle;
    real rate;
    if (!$value$plusargs("pages=%d", pages)) pages = 1700;
    bias_enable_window(0);
    host_rt = 4;
    for (int page = 0; page < pages; page++) bias_flip(0, page, 1);
    host_rt = 200;
    for (int i = 0; i < 16 * pages; i++) lines.push_back(bias_line(0, 0) + i);
    lines.shuffle();
    for (int i = 0; i < lines.size(); i++) begin
      tb_req_t item;
      item = request(stores ? BK_OP_WRITE : BK_OP_READ, lines[i], 64 * $urandom_range(3), 64);
      push(i % BK_PORTS, item);
    end
    for (int port = 0; port < BK_PORTS; port++) begin
      eng_cfg[port].valid_gap_pct = 0;
      eng_cfg[port].rsp_stall_pct = 0;
      eng_cfg[port].max_outstanding = 64;
    end
    bias_counter(0, 3, fills_before);
    okay_before = mem_r_okay[0];
    wait_cycles(1000);
    sectors = -mem_r_okay[0];
    completed = 0;
    for (int port = 0; port < BK_PORTS; port++) completed -= eng_completed[port];
    open_sum = -mem_reads_open_sum[0];
    stalled = -mem_r_stall[0];
    idle = -mem_r_idle[0];
    wait_cycles(20000);
    sectors += mem_r_okay[0];
    for (int port = 0; port < BK_PORTS; port++) completed += eng_completed[port];
    open_sum += mem_reads_open_sum[0];
    stalled += mem_r_stall[0];
    idle += mem_r_idle[0];
    $display("over the window: %0.1f reads open at the memory on average, R valid and not ready in %0d cycles, no R valid in %0d cycles",
             real'(open_sum) / 20000.0, stalled, idle);
    for (int port = 0; port < BK_PORTS; port++) begin
      if (dir_q[port].size() == 0) tb_error("device-bias miss traffic ran out of new lines before the window ended");
      dir_q[port].delete();
    end
    wait_idle(wd_bound);
    bias_counter(0, 3, fills_after);
    if (fills_after - fills_before != mem_r_okay[0] - okay_before)
      tb_error($sformatf("memory fill counter moved by %0d for %0d beats", fills_after - fills_before,
                         mem_r_okay[0] - okay_before));
    rate = real'(sectors) / 20000.0;
    if (stores) begin
      $display("single-sector device-bias store misses: %0.3f sectors installed and %0.3f stores completed per cycle (reported, no target)",
               rate, real'(completed) / 20000.0);
      bias_walk_start(0, bias_line(0, 0), bias_line(pages - 1, 15), 1);
      bias_walk_wait(0);
    end else begin
      $display("single-sector device-bias misses at a %0d-cycle memory: %0.3f sectors per cycle (target 0.9)",
               mem_latency, rate);
      if (rate < 0.9) tb_error("device-bias misses below 0.9 sectors per cycle");
    end
  endtask

  // random reads, writes and adds over a footprint half in device bias, with flips under traffic
  task automatic test_rand_dev();
    eng_cfg_t config_new;
    longint limit;
    bias_enable_window(0);
    for (int page = 0; page < 16; page++) bias_flip(0, page, 1);
    config_new = traffic();
    config_new.base_line = bias_line(0, 0);
    config_new.lines = 32 * 16;
    config_new.hot_lines = 48;
    config_new.max_outstanding = 8;
    set_traffic(0, BK_PORTS - 1, ENG_RANDOM, config_new);
    config_new.base_line = bias_line(16, 0);
    config_new.lines = 16 * 16;
    config_new.hot_lines = 24;
    set_traffic(BK_PORTS, ENGINES - 1, ENG_RANDOM, config_new);
    host_third_base_line = bias_line(0, 0);
    host_third_lines = 32 * 16;
    host_third_permille = 10;
    limit = cycle + run_cycles;
    while (cycle < limit && tb_errors < 20) begin
      int page;
      wait_cycles(longint'(1500 + $urandom_range(2000)));
      page = $urandom_range(15);
      fork
        bias_flip(0, page, bias_of(0, page) != PAGE_DEVICE);
        begin
          if (rand_pct(30)) begin
            wait_cycles(longint'($urandom_range(40)));
            bias_walk_start(0, bias_line(page, 0), bias_line(page, 15), 1);
            bias_walk_wait(0);
          end
        end
      join
    end
    stop_traffic();
    host_third_permille = 0;
    wait_idle(wd_bound);
    bias_expect_errors(0, 0, 0, 0, "random device-bias traffic");
    bias_expect_errors(1, 0, 0, 0, "random device-bias traffic");
    host_third_base_line = BASE_LINE;
    host_third_lines = CFG.sets / 2;
    bias_restore();
  endtask
