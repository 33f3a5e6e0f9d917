  // one-cycle corners around the eviction of a dirty line

  // Each round pins a set, so that a read miss of another line of the set (the trigger) must evict a
  // line whose sectors 0 and 1 are dirty, 2 clean and 3 invalid. A second event (engine requests, a
  // host snoop or a bias flip) is placed a swept number of cycles from the trigger, one cycle a round.
  // The victim choice and the capture reads cannot be seen at the ports, so every sweep runs from a
  // few cycles before the trigger to past the release of the tracker entry, and checks that it put the
  // second event on every cycle around the write-back leaving and around its acknowledge or B.

  localparam int EDGE_BASE = 32'h6_0000;
  localparam int EDGE_STREAM_BASE = 32'h7_0000;
  localparam int EDGE_FIRST_PAGE = 64;
  localparam int EDGE_RT = 12;
  localparam int EDGE_MEM_LATENCY = 16;
  localparam int EDGE_EARLY = 4;
  localparam int EDGE_SPAN = 2;
  localparam logic [3:0] EDGE_DIRTY = 4'b0011;

  // event kinds
  localparam int EDGE_ACCEPT = 0;
  localparam int EDGE_HREQ = 1;
  localparam int EDGE_ACK = 2;
  localparam int EDGE_SNOOP = 3;
  localparam int EDGE_SRSP = 4;
  localparam int EDGE_AR = 5;
  localparam int EDGE_AW = 6;
  localparam int EDGE_B = 7;
  localparam int EDGE_FLIP = 8;

  // where a snoop found the dirty sector
  localparam int EDGE_IN_WAY = 0;
  localparam int EDGE_IN_VICTIM = 1;
  localparam int EDGE_IN_TRACKER = 2;
  localparam int EDGE_GONE = 3;
  localparam int EDGE_WITH_DATA = 4;

  typedef struct {
    longint               cycle;
    int                   kind;
    int                   port;
    int                   op;
    int                   id;
    logic [BK_LINE_W-1:0] line;
    logic [3:0]           mask;
    logic [3:0]           datamask;
    logic [3:0]           kept;
    logic [3:0]           wbpend;
    bit                   nodata;
  } edge_event_t;

  // cycles of one round: trigger accepted, write-back sent (first flit or AW), entry freed (acknowledge
  // or B), and the swept event
  typedef struct {
    longint trigger;
    longint write;
    longint free;
    longint event_at;
  } edge_times_t;

  // the log is kept only in these tests, so that long runs of other tests do not grow it
  bit edge_watch;
  edge_event_t edge_log[$];
  int edge_flits_left[BK_PORTS];
  bit edge_hreq_open;
  bit edge_srsp_open;
  logic [BK_LINE_W-1:0] edge_snoop_line[256];
  int edge_next_index[int];
  int edge_device_lines;
  int edge_device_pages;
  int edge_sets_first;
  int edge_sets_count;
  int edge_round;
  int edge_hold;
  // coverage of the sweep, in two slots for the two directions of a flip
  int edge_slot;
  int edge_not_evicted[2];
  int edge_seen_trigger[2][EDGE_EARLY+EDGE_SPAN+1];
  int edge_seen_write[2][2*EDGE_SPAN+1];
  int edge_seen_free[2][2*EDGE_SPAN+1];
  bit edge_stream_on;
  bit edge_all;
  // means over a sweep of the snoop's lag behind its offset and of the write-back and release after
  // the trigger, to aim the rounds that fill the cycles a jittered sweep missed
  longint edge_lag_sum;
  longint edge_write_sum;
  longint edge_free_sum;
  int edge_lag_count;
  int edge_write_count;
  int edge_late_reads[2];
  bit edge_stream_first_port;

  // streamed lines sit in the lower half of the sets, two ways of each at most
  localparam int EDGE_STREAM_SETS = CFG.sets / 2;
  localparam int EDGE_STREAM_LINES = CFG.sets * CFG.ways / 4 < 32 ? CFG.sets * CFG.ways / 4 : 32;

  function automatic int edge_stream_line(input int index);
    return EDGE_STREAM_BASE + (index / EDGE_STREAM_SETS) * CFG.sets + index % EDGE_STREAM_SETS;
  endfunction

  // port events of instance 0
  /* verilator lint_off BLKSEQ */
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int port = 0; port < BK_PORTS; port++) edge_flits_left[port] = 0;
      edge_hreq_open = 0;
      edge_srsp_open = 0;
    end else if (edge_watch) begin
      edge_event_t item;
      for (int port = 0; port < BK_PORTS; port++) begin
        if (tb_top.g_inst[0].eng_req_valid[port] && tb_top.g_inst[0].eng_req_ready[port]) begin
          bk_eng_req_t flit;
          flit = tb_top.g_inst[0].eng_req[port];
          if (edge_flits_left[port] == 0) begin
            tb_req_t shape;
            shape = '0;
            shape.opcode = flit.opcode;
            shape.addr = flit.addr;
            shape.len = flit.len;
            edge_flits_left[port] = request_flits(shape);
            item = '{default: 0};
            item.cycle = cycle;
            item.kind = EDGE_ACCEPT;
            item.port = port;
            item.op = int'(flit.opcode);
            item.line = flit.addr[BK_ADDR_W-1:8];
            item.mask = bk_sector_mask(flit.addr[7:0], flit.len);
            edge_log.push_back(item);
          end
          edge_flits_left[port]--;
        end
      end

      if (tb_top.host_req_valid[0] && tb_top.host_req_ready[0]) begin
        bk_hreq_flit_t flit;
        flit = tb_top.host_req[0];
        if (!edge_hreq_open) begin
          item = '{default: 0};
          item.cycle = cycle;
          item.kind = EDGE_HREQ;
          item.op = int'(flit.op);
          item.id = int'(flit.txn);
          item.line = flit.line;
          item.mask = flit.mask;
          item.nodata = flit.nodata;
          edge_log.push_back(item);
        end
        edge_hreq_open = !flit.last;
      end

      if (tb_top.host_rsp_valid[0] && tb_top.host_rsp_ready[0] && tb_top.host_rsp[0].op == BK_HRSP_WB_ACK) begin
        item = '{default: 0};
        item.cycle = cycle;
        item.kind = EDGE_ACK;
        item.id = int'(tb_top.host_rsp[0].txn);
        edge_log.push_back(item);
      end

      if (tb_top.host_snp_valid[0] && tb_top.host_snp_ready[0]) begin
        bk_snp_t snoop;
        snoop = tb_top.host_snp[0];
        item = '{default: 0};
        item.cycle = cycle;
        item.kind = EDGE_SNOOP;
        item.op = int'(snoop.op);
        item.id = int'(snoop.id);
        item.line = snoop.line;
        item.mask = snoop.mask;
        edge_snoop_line[snoop.id] = snoop.line;
        edge_log.push_back(item);
      end

      if (tb_top.host_srsp_valid[0] && tb_top.host_srsp_ready[0]) begin
        bk_srsp_flit_t flit;
        flit = tb_top.host_srsp[0];
        if (!edge_srsp_open && flit.op == BK_SRSP_SNOOP) begin
          item = '{default: 0};
          item.cycle = cycle;
          item.kind = EDGE_SRSP;
          item.id = int'(flit.id);
          item.line = edge_snoop_line[flit.id];
          item.mask = flit.mask;
          item.datamask = flit.datamask;
          item.kept = flit.kept_s;
          item.wbpend = flit.wbpend;
          edge_log.push_back(item);
        end
        edge_srsp_open = !flit.last;
      end

      if (tb_top.g_inst[0].axi_ar_valid && tb_top.g_inst[0].axi_ar_ready) begin
        item = '{default: 0};
        item.cycle = cycle;
        item.kind = EDGE_AR;
        item.id = int'(tb_top.g_inst[0].axi_ar.id);
        item.line = tb_top.g_inst[0].axi_ar.addr[BK_ADDR_W-1:8];
        item.mask = edge_span(tb_top.g_inst[0].axi_ar.addr[7:6], tb_top.g_inst[0].axi_ar.len);
        edge_log.push_back(item);
      end

      if (tb_top.g_inst[0].axi_aw_valid && tb_top.g_inst[0].axi_aw_ready) begin
        item = '{default: 0};
        item.cycle = cycle;
        item.kind = EDGE_AW;
        item.id = int'(tb_top.g_inst[0].axi_aw.id);
        item.line = tb_top.g_inst[0].axi_aw.addr[BK_ADDR_W-1:8];
        item.mask = edge_span(tb_top.g_inst[0].axi_aw.addr[7:6], tb_top.g_inst[0].axi_aw.len);
        edge_log.push_back(item);
      end

      if (tb_top.g_inst[0].axi_b_valid && tb_top.g_inst[0].axi_b_ready) begin
        item = '{default: 0};
        item.cycle = cycle;
        item.kind = EDGE_B;
        item.id = int'(tb_top.g_inst[0].axi_b.id);
        edge_log.push_back(item);
      end

      if (tb_top.g_inst[0].apb_psel && tb_top.g_inst[0].apb_penable && tb_top.g_inst[0].apb_pready &&
          tb_top.g_inst[0].apb_pwrite && tb_top.g_inst[0].apb_paddr[11:2] == 10'(12'h044 >> 2) &&
          tb_top.g_inst[0].apb_pwdata[0]) begin
        item = '{default: 0};
        item.cycle = cycle;
        item.kind = EDGE_FLIP;
        item.op = int'(tb_top.g_inst[0].apb_pwdata[1]);
        edge_log.push_back(item);
      end
    end
  end
  /* verilator lint_on BLKSEQ */

  function automatic logic [3:0] edge_span(input logic [1:0] first, input logic [7:0] length);
    logic [3:0] mask;
    mask = '0;
    for (int s = 0; s < 4; s++) if (s >= int'(first) && s <= int'(first) + int'(length)) mask[s] = 1'b1;
    return mask;
  endfunction

  // lines and sets

  function automatic int edge_pick_set();
    int set;
    set = edge_sets_first + edge_round % edge_sets_count;
    edge_round++;
    return set;
  endfunction

  // a line of the set that no earlier round used
  function automatic int edge_host_line(input int set);
    int index;
    if (!edge_next_index.exists(set)) edge_next_index[set] = 1;
    index = edge_next_index[set];
    edge_next_index[set] = index + 1;
    return EDGE_BASE + set + CFG.sets * index;
  endfunction

  // the next unused line of the device-bias pages, flipping a further page when they run out
  task automatic edge_device_line(output int line);
    if (edge_device_lines == 16 * edge_device_pages) begin
      bias_flip(0, EDGE_FIRST_PAGE + edge_device_pages, 1);
      edge_device_pages++;
    end
    line = bias_line(EDGE_FIRST_PAGE + edge_device_lines / 16, edge_device_lines % 16);
    edge_device_lines++;
    edge_round++;
  endtask

  // every port sends back to back and takes every beat at once; the host and memory answer quickly
  task automatic edge_begin(input int sets_first, input int sets_count);
    edge_watch = 1;
    evict_ports();
    host_rt = EDGE_RT;
    host_split_pct = 0;
    mem_latency = EDGE_MEM_LATENCY;
    mem_b_latency = EDGE_MEM_LATENCY;
    edge_sets_first = sets_first;
    edge_sets_count = sets_count;
    // the pins must outlast the write of the line and the trigger, but no more, to keep rounds short
    edge_hold = 120 + 4 * EDGE_RT + 2 * EDGE_MEM_LATENCY;
    // the default configuration runs a part of the variants, unless all are asked for
    edge_all = CFG.sets * CFG.ways <= 256 || $test$plusargs("edge_all");
    edge_round = 0;
    edge_device_lines = 0;
    edge_device_pages = 0;
  endtask

  task automatic edge_finish(input string name);
    logic [31:0] status;
    read_reg(0, 12'h050, status);
    if (status != 0) tb_error($sformatf("%s: ERR_STATUS 0x%08h at the end", name, status));
    host_rt = 200;
    mem_latency = 120;
    mem_b_latency = 120;
    evict_stop_on_failure();
  endtask

  // The other ways of the set are taken by misses that the host leaves unordered, then the line is
  // written in sectors 0 and 1 and read in sector 2.
  task automatic edge_prepare(input int line, input int set);
    for (int k = 1; k < CFG.ways; k++) begin
      int other;
      other = edge_host_line(set);
      defer_q.push_back('{agent: 0, line: line_of(other), cycles: edge_hold});
      push(1 + k % 3, request(BK_OP_READ, other, 0, 64));
    end
    wait_cycles(40);
    push(0, request(BK_OP_WRITE, line, 0, 128));
    push(0, request(BK_OP_READ, line, 128, 64));
    wait_port(0, completion_bound());
  endtask

  // a round ends when every request, host transaction and snoop is done; a hung round ends the test
  task automatic edge_round_done(input string name);
    longint start;
    start = cycle;
    while (!engines_idle() || host_busy != 0 || third_q.size() != 0) begin
      @(posedge clk);
      if (cycle - start > completion_bound()) begin
        tb_error($sformatf("%s: round %0d still open after %0d cycles", name, edge_round, completion_bound()));
        for (int key = 0; key < ENGINES; key++)
        if (eng_outstanding[key] != 0) $display("  engine %0d: %0d outstanding", key, eng_outstanding[key]);
        evict_stop_on_failure();
      end
    end
  endtask

  // the line is read whole from another port, and from the other agent under host bias
  task automatic edge_read_back(input string name, input int line, input bit other_agent);
    push(2, request(BK_OP_READ, line, 0, 256));
    if (other_agent) push(BK_PORTS, request(BK_OP_READ, line, 0, 256));
    edge_round_done(name);
  endtask

  // event search

  function automatic int edge_find(input int kind, input int from, input longint line, input int id);
    for (int i = from; i < edge_log.size(); i++) begin
      if (edge_log[i].kind != kind) continue;
      if (line >= 0 && longint'(edge_log[i].line) != line) continue;
      if (id >= 0 && edge_log[i].id != id) continue;
      return i;
    end
    return -1;
  endfunction

  // the trigger's acceptance, and the write-back of the line's dirty sectors with its release
  function automatic edge_times_t edge_times(input int from, input int trigger_line, input int line);
    edge_times_t times;
    int index;
    times = '{trigger: -1, write: -1, free: -1, event_at: -1};
    index = edge_find(EDGE_ACCEPT, from, longint'(trigger_line), -1);
    if (index >= 0) times.trigger = edge_log[index].cycle;
    for (int i = from; i < edge_log.size(); i++) begin
      bit host_write;
      bit device_write;
      host_write = edge_log[i].kind == EDGE_HREQ && edge_log[i].op == int'(BK_HREQ_WRITEBACK);
      device_write = edge_log[i].kind == EDGE_AW;
      if (!(host_write || device_write) || edge_log[i].line != line_of(line)) continue;
      if ((edge_log[i].mask & EDGE_DIRTY) == 0) continue;
      times.write = edge_log[i].cycle;
      index = edge_find(host_write ? EDGE_ACK : EDGE_B, i + 1, -1, edge_log[i].id);
      if (index >= 0) times.free = edge_log[index].cycle;
      break;
    end
    return times;
  endfunction

  // sweep coverage

  function automatic void edge_cover_clear();
    for (int slot = 0; slot < 2; slot++) begin
      for (int i = 0; i <= EDGE_EARLY + EDGE_SPAN; i++) edge_seen_trigger[slot][i] = 0;
      for (int i = 0; i <= 2 * EDGE_SPAN; i++) begin
        edge_seen_write[slot][i] = 0;
        edge_seen_free[slot][i]  = 0;
      end
      edge_not_evicted[slot] = 0;
    end
    edge_slot = 0;
    edge_lag_sum = 0;
    edge_write_sum = 0;
    edge_free_sum = 0;
    edge_lag_count = 0;
    edge_write_count = 0;
  endfunction

  function automatic void edge_cover(input edge_times_t times);
    int offset;
    if (times.event_at < 0) return;
    if (times.trigger >= 0) begin
      offset = int'(times.event_at - times.trigger);
      if (offset >= -EDGE_EARLY && offset <= EDGE_SPAN) edge_seen_trigger[edge_slot][offset+EDGE_EARLY]++;
    end
    if (times.write < 0 || times.free < 0) begin
      edge_not_evicted[edge_slot]++;
      return;
    end
    if (times.trigger >= 0) begin
      edge_write_sum += times.write - times.trigger;
      edge_free_sum += times.free - times.trigger;
      edge_write_count++;
    end
    offset = int'(times.event_at - times.write);
    if (offset >= -EDGE_SPAN && offset <= EDGE_SPAN) edge_seen_write[edge_slot][offset+EDGE_SPAN]++;
    offset = int'(times.event_at - times.free);
    if (offset >= -EDGE_SPAN && offset <= EDGE_SPAN) edge_seen_free[edge_slot][offset+EDGE_SPAN]++;
  endfunction

  // every cycle from a few before the trigger, and every cycle around the write-back and its release
  // the first cycle around the write-back or the release that the sweep has not reached, as an offset
  // from the trigger; false when none is left
  function automatic bit edge_first_missed(input int slot, output longint offset);
    offset = 0;
    if (edge_write_count == 0) return 0;
    for (int i = 0; i <= 2 * EDGE_SPAN; i++) begin
      if (edge_seen_write[slot][i] == 0) begin
        offset = edge_write_sum / longint'(edge_write_count) + longint'(i - EDGE_SPAN);
        return 1;
      end
      if (edge_seen_free[slot][i] == 0) begin
        offset = edge_free_sum / longint'(edge_write_count) + longint'(i - EDGE_SPAN);
        return 1;
      end
    end
    return 0;
  endfunction

  function automatic string edge_missed(input int slot);
    string missed;
    missed = "";
    for (int i = 0; i <= EDGE_EARLY + EDGE_SPAN; i++)
    if (edge_seen_trigger[slot][i] == 0) missed = {missed, $sformatf(" trigger%0d", i - EDGE_EARLY)};
    for (int i = 0; i <= 2 * EDGE_SPAN; i++) begin
      if (edge_seen_write[slot][i] == 0) missed = {missed, $sformatf(" write%0d", i - EDGE_SPAN)};
      if (edge_seen_free[slot][i] == 0) missed = {missed, $sformatf(" free%0d", i - EDGE_SPAN)};
    end
    return missed;
  endfunction

  function automatic void edge_cover_report(input string what, input int slot);
    string missed;
    missed = edge_missed(slot);
    $display("%s: %0d rounds without the eviction seen%s", what, edge_not_evicted[slot],
             missed == "" ? "" : {", not reached:", missed});
  endfunction

  function automatic void edge_cover_check(input string what, input int slot);
    string missed;
    missed = edge_missed(slot);
    $display("%s: %0d rounds without the eviction seen%s", what, edge_not_evicted[slot],
             missed == "" ? "" : {", never reached:", missed});
    if (missed != "") tb_error($sformatf("%s: the sweep never placed its event at%s", what, missed));
  endfunction

  // The sweep runs to a few cycles past the release of the tracker entry, which one round without the
  // second event measures.
  task automatic edge_measure(input string name, input bit device, output int last_offset);
    int line;
    int set;
    int trigger;
    int from;
    edge_times_t times;
    if (device) begin
      edge_device_line(line);
      set = line % CFG.sets;
    end else begin
      set  = edge_pick_set();
      line = edge_host_line(set);
    end
    edge_prepare(line, set);
    trigger = edge_host_line(set);
    from = edge_log.size();
    push(0, request(BK_OP_READ, trigger, 0, 64));
    edge_round_done(name);
    times = edge_times(from, trigger, line);
    last_offset = 40;
    if (times.trigger < 0 || times.write < 0 || times.free < 0)
      tb_error($sformatf("%s: the trigger did not evict line 0x%010h", name, line));
    else last_offset = int'(times.free - times.trigger) + EDGE_SPAN + 2;
    $display("%s: write-back %0d and release %0d cycles after the trigger, sweep to %0d", name,
             times.write - times.trigger, times.free - times.trigger, last_offset);
    edge_read_back(name, line, !device);
  endtask

  // engine requests around the eviction

  // Variant v: 0 read of sector 1, 1 write of sector 0, 2 add to sectors 0 and 1, 3 read of the clean
  // sector 2, 4 write of the invalid sector 3, 5 add to sector 3, all from port 1; 6 adds to sector 1
  // from ports 1 to 3; 7 a read, a write and an add of sector 1 from ports 1 to 3; 8 a write of sector
  // 3, a read of sector 1 and an add to sector 2 from ports 1 to 3.
  localparam int EDGE_REQUEST_VARIANTS = 9;

  function automatic void edge_requests(input int variant, input int line, input bit device, ref int keys[$],
                                        ref tb_req_t items[$]);
    bk_eng_op_e add;
    add = device ? BK_OP_ADD_INT32 : BK_OP_ADD_FP32;
    keys.delete();
    items.delete();
    case (variant)
      0: items.push_back(request(BK_OP_READ, line, 64, 64));
      1: items.push_back(request(BK_OP_WRITE, line, 0, 64));
      2: items.push_back(request(add, line, 0, 128));
      3: items.push_back(request(BK_OP_READ, line, 128, 64));
      4: items.push_back(request(BK_OP_WRITE, line, 192, 64));
      5: items.push_back(request(add, line, 192, 64));
      6: for (int k = 0; k < 3; k++) items.push_back(request(add, line, 64, 64));
      7: begin
        items.push_back(request(BK_OP_READ, line, 64, 64));
        items.push_back(request(BK_OP_WRITE, line, 64, 64));
        items.push_back(request(add, line, 64, 64));
      end
      default: begin
        items.push_back(request(BK_OP_WRITE, line, 192, 64));
        items.push_back(request(BK_OP_READ, line, 64, 64));
        items.push_back(request(add, line, 128, 64));
      end
    endcase
    foreach (items[i]) keys.push_back(1 + i);
  endfunction

  // One round of a request sweep. Checked beyond the reference model and the bound: no request for a
  // dirty sector of the line leaves between the trigger and the release of the tracker entry, every
  // dirty sector is written back exactly once, and after the write-back the line is requested only in
  // the sectors of the swept requests.
  task automatic edge_request_round(input string name, input bit device, input int variant, input int offset);
    int line;
    int set;
    int trigger;
    int from;
    int keys[$];
    tb_req_t items[$];
    logic [3:0] targets;
    edge_times_t times;
    string what;
    if (device) begin
      edge_device_line(line);
      set = line % CFG.sets;
    end else begin
      set  = edge_pick_set();
      line = edge_host_line(set);
    end
    what = $sformatf("%s variant %0d offset %0d line 0x%010h", name, variant, offset, line);
    edge_prepare(line, set);
    trigger = edge_host_line(set);
    edge_requests(variant, line, device, keys, items);
    targets = '0;
    foreach (items[i]) targets |= bk_sector_mask(items[i].addr[7:0], items[i].len);
    from = edge_log.size();
    if (offset < 0) begin
      foreach (items[i]) push(keys[i], items[i]);
      wait_cycles(longint'(offset) * -1);
      push(0, request(BK_OP_READ, trigger, 0, 64));
    end else begin
      push(0, request(BK_OP_READ, trigger, 0, 64));
      wait_cycles(longint'(offset));
      foreach (items[i]) push(keys[i], items[i]);
    end
    edge_round_done(name);

    times = edge_times(from, trigger, line);
    for (int i = from; i < edge_log.size(); i++)
    if (edge_log[i].kind == EDGE_ACCEPT && edge_log[i].line == line_of(line) && edge_log[i].port != 0 &&
        (times.event_at < 0 || edge_log[i].cycle < times.event_at))
      times.event_at = edge_log[i].cycle;
    edge_cover(times);
    if (times.write >= 0 && times.free >= 0) begin
      for (int s = 0; s < 4; s++) begin
        int written;
        if (!EDGE_DIRTY[s]) continue;
        written = 0;
        for (int i = from; i < edge_log.size(); i++)
        if (edge_log[i].line == line_of(line) && edge_log[i].mask[s] &&
            ((edge_log[i].kind == EDGE_HREQ && edge_log[i].op == int'(BK_HREQ_WRITEBACK)) ||
             edge_log[i].kind == EDGE_AW))
          written++;
        if (written != 1) tb_error($sformatf("%s: dirty sector %0d written back %0d times", what, s, written));
      end
      for (int i = from; i < edge_log.size(); i++) begin
        bit fetch;
        logic [3:0] asked;
        if (edge_log[i].line != line_of(line)) continue;
        fetch = edge_log[i].kind == EDGE_AR ||
            (edge_log[i].kind == EDGE_HREQ && !edge_log[i].nodata &&
             edge_log[i].op inside {int'(BK_HREQ_RD_SHARED), int'(BK_HREQ_RD_OWN), int'(BK_HREQ_UPGRADE)});
        if (!fetch) continue;
        asked = edge_log[i].mask;
        if ((asked & EDGE_DIRTY) != 0 && edge_log[i].cycle >= times.trigger && edge_log[i].cycle <= times.free)
          tb_error($sformatf(
                   "%s: sectors %b of the line requested in cycle %0d, between the trigger in %0d and the release in %0d",
                   what, asked, edge_log[i].cycle, times.trigger, times.free));
        if (edge_log[i].cycle > times.write && (asked & ~targets) != 0)
          tb_error($sformatf("%s: sectors %b requested after the write-back, for requests of sectors %b", what,
                             asked, targets));
      end
    end
    edge_read_back(name, line, !device);
  endtask

  task automatic edge_request_sweep(input string name, input bit device);
    int last_offset;
    edge_measure(name, device, last_offset);
    for (int variant = 0; variant < EDGE_REQUEST_VARIANTS; variant++) begin
      string what;
      if (!edge_all && !(variant inside {0, 2, 4, 7})) continue;
      what = $sformatf("%s variant %0d", name, variant);
      edge_cover_clear();
      for (int offset = -EDGE_EARLY; offset <= last_offset; offset++)
        edge_request_round(name, device, variant, offset);
      edge_cover_check(what, 0);
    end
  endtask

  // host snoops around the eviction

  // One round: a snoop of sector 1 or of the whole line. Every dirty sector must leave the block
  // exactly once, in the snoop response or in the write-back.
  task automatic edge_snoop_round(input string name, input int offset, input bit shared, input bit whole,
                                  ref int found[5]);
    int line;
    int set;
    int trigger;
    int from;
    int snoop;
    int answer;
    third_req_t message;
    edge_times_t times;
    string what;
    set  = edge_pick_set();
    line = edge_host_line(set);
    what = $sformatf("%s %s offset %0d line 0x%010h", name, shared ? "snoop-shared" : "snoop-invalidate",
                     offset, line);
    if (edge_stream_on) snoop_uncounted[line_of(line)] = 1;
    edge_prepare(line, set);
    trigger = edge_host_line(set);
    message = '{op: shared ? THIRD_SNOOP_SHARED : THIRD_SNOOP_INV, line: line_of(line),
                mask: whole ? 4'hf : 4'b0010, broadcast: 1'b1, write: 1'b0};
    from = edge_log.size();
    if (offset < 0) begin
      third_q.push_back(message);
      wait_cycles(longint'(offset) * -1);
      push(0, request(BK_OP_READ, trigger, 0, 64));
      edge_stream_first_port = 1;
    end else begin
      push(0, request(BK_OP_READ, trigger, 0, 64));
      edge_stream_first_port = 1;
      wait_cycles(longint'(offset));
      third_q.push_back(message);
    end
    if (edge_stream_on) begin
      // a clean sector of a streamed line, whose answer must meet the loaded bound
      third_q.push_back('{op: THIRD_SNOOP_SHARED,
                        line: line_of(edge_stream_line(int'($urandom_range(EDGE_STREAM_LINES - 1)))),
                        mask: 4'(1 << $urandom_range(3)), broadcast: 1'b1, write: 1'b0});
      wait_cycles(longint'(4 * EDGE_RT + 100));
      edge_stream_on = 0;
    end
    edge_round_done(name);

    times = edge_times(from, trigger, line);
    snoop = edge_find(EDGE_SNOOP, from, longint'(line), -1);
    answer = (snoop < 0) ? -1 : edge_find(EDGE_SRSP, snoop + 1, -1, edge_log[snoop].id);
    if (snoop < 0 || answer < 0) begin
      tb_error($sformatf("%s: snoop or its response not seen", what));
    end else begin
      edge_event_t rsp;
      rsp = edge_log[answer];
      times.event_at = edge_log[snoop].cycle;
      if (times.trigger >= 0) begin
        edge_lag_sum += times.event_at - times.trigger - longint'(offset);
        edge_lag_count++;
      end
      if (rsp.wbpend[1]) found[EDGE_IN_TRACKER]++;
      else if (rsp.datamask[1] && rsp.kept[1]) found[EDGE_IN_WAY]++;
      else if (rsp.datamask[1] && shared) found[EDGE_IN_VICTIM]++;
      else if (rsp.datamask[1]) found[EDGE_WITH_DATA]++;
      else found[EDGE_GONE]++;
      for (int s = 0; s < 4; s++) begin
        int sent;
        if (!EDGE_DIRTY[s]) continue;
        sent = 0;
        for (int i = from; i < edge_log.size(); i++) begin
          if (edge_log[i].line != line_of(line)) continue;
          if (edge_log[i].kind == EDGE_HREQ && edge_log[i].op == int'(BK_HREQ_WRITEBACK) && edge_log[i].mask[s])
            sent++;
          if (edge_log[i].kind == EDGE_SRSP && edge_log[i].datamask[s]) sent++;
        end
        if (sent != 1)
          tb_error($sformatf("%s: dirty sector %0d left the block %0d times (snoop answer data %b kept %b pending %b)",
                             what, s, sent, rsp.datamask, rsp.kept, rsp.wbpend));
      end
    end
    edge_cover(times);
    edge_read_back(name, line, 1);
  endtask

  // Every kind of answer must be met by each sweep: in the way (snoop-shared keeps it), taken from the
  // victim buffer, pending in the tracker, and gone after the acknowledge.
  task automatic edge_snoop_sweep(input string name, input bit stream);
    int last_offset;
    edge_measure(name, 0, last_offset);
    if (stream) last_offset += 8;
    for (int variant = 0; variant < 4; variant++) begin
      int found[5];
      bit shared;
      bit whole;
      string what;
      shared = variant % 2 == 1;
      whole = variant >= 2;
      what = $sformatf("%s %s of %s", name, shared ? "snoop-shared" : "snoop-invalidate",
                       whole ? "the line" : "sector 1");
      if (!edge_all && variant != 1 && variant != 2) continue;
      found = '{default: 0};
      edge_cover_clear();
      // the host model passes a snoop on some cycles after it is queued, so the sweep starts earlier
      for (int offset = -EDGE_EARLY - 8; offset <= last_offset; offset++)
        edge_snoop_start(name, offset, shared, whole, stream, found);
      // streaming moves the write-back by a few cycles from round to round, so rounds aimed at the
      // cycles still missing follow, each a cycle apart
      for (int extra = 0; extra < 24; extra++) begin
        longint offset;
        if (!edge_first_missed(0, offset) || edge_lag_count == 0) break;
        offset = offset - edge_lag_sum / longint'(edge_lag_count) + longint'(extra % 3 - 1);
        edge_snoop_start(name, int'(offset), shared, whole, stream, found);
      end
      $display("%s: in the way %0d, victim buffer %0d, data from way or victim %0d, tracker %0d, gone %0d", what,
               found[EDGE_IN_WAY], found[EDGE_IN_VICTIM], found[EDGE_WITH_DATA], found[EDGE_IN_TRACKER],
               found[EDGE_GONE]);
      // Under streaming the write-back moves with the bank slots the streams leave, and a snoop that
      // takes the sector moves it as well, so only the places met are required there.
      if (stream) begin
        edge_cover_report(what, 0);
        continue;
      end
      if (found[EDGE_IN_TRACKER] == 0 || found[EDGE_GONE] == 0 ||
          (shared ? found[EDGE_IN_WAY] == 0 || found[EDGE_IN_VICTIM] == 0 : found[EDGE_WITH_DATA] == 0))
        tb_error($sformatf("%s: the sweep missed a place of the dirty sector", what));
      edge_cover_check(what, 0);
    end
  endtask

  task automatic edge_snoop_start(input string name, input int offset, input bit shared, input bit whole,
                                  input bit stream, ref int found[5]);
    if (stream) begin
      edge_stream_on = 1;
      edge_stream_first_port = 0;
      fork
        edge_stream_feed();
      join_none
    end
    edge_snoop_round(name, offset, shared, whole, found);
  endtask

  // whole-line reads of warm lines on every port, a few queued on each
  task automatic edge_stream_feed();
    while (edge_stream_on) begin
      for (int port = edge_stream_first_port ? 0 : 1; port < BK_PORTS; port++)
      if (dir_q[port].size() < 2)
        push(port, request(BK_OP_READ, edge_stream_line(int'($urandom_range(EDGE_STREAM_LINES - 1))), 0, 256));
      @(posedge clk);
    end
  endtask

  // bias flips around the eviction

  // One round on a line of the flipped page: the flip command and a read of sector 0 from port 1 are
  // placed at the swept offset. The flip's messages must wait for the write of the line and the
  // release of its tracker entry, every dirty sector is written exactly once, and a read accepted after
  // the command is served under the new bias.
  task automatic edge_flip_round(input string name, input int page, input bit to_device, input int offset);
    int line;
    int set;
    int trigger;
    int from;
    int trace_from;
    int aw_from;
    int flip;
    int accept;
    longint done_cycle;
    int read_delay;
    apb_rsp_t result;
    edge_times_t times;
    string what;
    line = bias_line(page, edge_round % 16);
    edge_round++;
    set = line % CFG.sets;
    what = $sformatf("%s to %s offset %0d line 0x%010h", name, to_device ? "device" : "host", offset, line);
    edge_prepare(line, set);
    trigger = edge_host_line(set);
    trace_from = host_req_trace.size();
    aw_from = mem_aw_trace[0].size();
    from = edge_log.size();
    page_bias[0][page] = to_device ? PAGE_TO_DEVICE : PAGE_TO_HOST;
    // on odd offsets the read goes in after the command's transfer, and waits for the flip
    read_delay = (offset % 2 == 0) ? 0 : 6;
    if (offset < 0) begin
      edge_flip_command(to_device, line, read_delay);
      wait_cycles(longint'(offset) * -1);
      push(0, request(BK_OP_READ, trigger, 0, 64));
    end else begin
      push(0, request(BK_OP_READ, trigger, 0, 64));
      wait_cycles(longint'(offset));
      edge_flip_command(to_device, line, read_delay);
    end
    while (apb_result[0].size() == 0) @(posedge clk);
    result = apb_result[0].pop_front();
    if (result.error || !result.done) tb_error($sformatf("%s: flip command failed", what));
    bias_cmd_cycle[0] = cycle;
    bias_flip_wait(0, page, to_device, done_cycle);
    edge_round_done(name);
    bias_check_flip(0, page, to_device, 1, trace_from, aw_from);

    times = edge_times(from, trigger, line);
    flip = edge_find(EDGE_FLIP, from, -1, -1);
    accept = -1;
    for (int i = from; i < edge_log.size() && accept < 0; i++)
    if (edge_log[i].kind == EDGE_ACCEPT && edge_log[i].port == 1 && edge_log[i].line == line_of(line)) accept = i;
    if (flip < 0 || accept < 0) begin
      tb_error($sformatf("%s: flip command or read not seen", what));
    end else begin
      times.event_at = edge_log[flip].cycle;
      for (int s = 0; s < 4; s++) begin
        int written;
        if (!EDGE_DIRTY[s]) continue;
        written = 0;
        for (int i = from; i < edge_log.size(); i++)
        if (edge_log[i].line == line_of(line) && edge_log[i].mask[s] &&
            ((edge_log[i].kind == EDGE_HREQ && edge_log[i].op == int'(BK_HREQ_WRITEBACK)) ||
             edge_log[i].kind == EDGE_AW))
          written++;
        if (written != 1) tb_error($sformatf("%s: dirty sector %0d written %0d times", what, s, written));
      end
      // a read accepted two cycles after the command's APB transfer or later waits for the flip
      if (edge_log[accept].cycle > edge_log[flip].cycle + 1) begin
        int old_path;
        int new_path;
        edge_late_reads[to_device]++;
        old_path = 0;
        new_path = 0;
        for (int i = from; i < edge_log.size(); i++) begin
          bit host_fetch;
          if (edge_log[i].line != line_of(line) || !edge_log[i].mask[0]) continue;
          host_fetch = edge_log[i].kind == EDGE_HREQ && !edge_log[i].nodata &&
              edge_log[i].op inside {int'(BK_HREQ_RD_SHARED), int'(BK_HREQ_RD_OWN), int'(BK_HREQ_UPGRADE)};
          if (edge_log[i].cycle <= edge_log[flip].cycle) continue;
          if (host_fetch) begin
            if (to_device) old_path++;
            else new_path++;
          end
          if (edge_log[i].kind == EDGE_AR) begin
            if (to_device) new_path++;
            else old_path++;
          end
        end
        if (old_path != 0 || new_path != 1)
          tb_error($sformatf(
                   "%s: read accepted in cycle %0d after the command in %0d fetched %0d times under the old bias and %0d under the new",
                   what, edge_log[accept].cycle, edge_log[flip].cycle, old_path, new_path));
      end
    end
    edge_cover(times);

    // the host may snoop a page it has just been handed back
    if (!to_device) begin
      third_q.push_back('{op: THIRD_SNOOP_INV, line: line_of(line), mask: 4'hf, broadcast: 1'b1, write: 1'b0});
      edge_round_done(name);
    end
    edge_read_back(name, line, !to_device);
  endtask

  task automatic edge_flip_command(input bit to_device, input int line, input int read_delay);
    apb_q[0].push_back('{write: 1'b1, addr: 12'h044, data: {30'd0, to_device, 1'b1}});
    fork
      begin
        wait_cycles(longint'(read_delay));
        push(1, request(BK_OP_READ, line, 0, 64));
      end
    join_none
  endtask

  // each offset flips the page to device bias over a host-bias eviction, and back over a device-bias one
  task automatic edge_flip_sweep(input string name);
    int host_last;
    int device_last;
    int page;
    int last_offset;
    bias_enable_window(0);
    edge_measure(name, 0, host_last);
    edge_measure(name, 1, device_last);
    page = EDGE_FIRST_PAGE + edge_device_pages;
    bias_write(0, 12'h040, 32'(page));
    last_offset = host_last > device_last ? host_last : device_last;
    edge_late_reads = '{default: 0};
    edge_cover_clear();
    // the command is one APB transfer, which starts later than a request, so the sweep starts earlier
    for (int offset = -EDGE_EARLY - 3; offset <= last_offset; offset++) begin
      edge_slot = 0;
      edge_flip_round(name, page, 1, offset);
      edge_slot = 1;
      edge_flip_round(name, page, 0, offset);
    end
    edge_cover_check($sformatf("%s to device bias", name), 0);
    edge_cover_check($sformatf("%s to host bias", name), 1);
    $display("%s: %0d reads to device bias and %0d to host bias accepted during a flip", name, edge_late_reads[1],
             edge_late_reads[0]);
    if (edge_late_reads[0] == 0 || edge_late_reads[1] == 0)
      tb_error($sformatf("%s: no read was accepted during a flip", name));
  endtask

  // tests

  task automatic test_edge_evict(input bit device);
    string name;
    name = device ? "edge_evict_device" : "edge_evict_host";
    edge_begin(0, CFG.sets);
    if (device) bias_enable_window(0);
    edge_request_sweep(name, device);
    if (device) bias_restore();
    edge_finish(name);
  endtask

  task automatic test_edge_snoop(input bit stream);
    string name;
    name = stream ? "edge_stream_snoop" : "edge_snoop";
    if (stream) begin
      // the rounds use sets apart from the streamed lines, which stay present and clean
      edge_begin(CFG.sets / 2, CFG.sets / 4);
      for (int k = 0; k < EDGE_STREAM_LINES; k++)
      push(k % BK_PORTS, request(BK_OP_READ, edge_stream_line(k), 0, 256));
      wait_idle(wd_bound);
      snoop_checks = 0;
      snoop_worst_valid = 0;
      snoop_measure = 1;
    end else begin
      edge_begin(0, CFG.sets);
    end
    edge_snoop_sweep(name, stream);
    if (stream) begin
      snoop_measure = 0;
      $display("%s: %0d clean snoops under streaming, at most %0d cycles from valid (bound %0d)", name,
               snoop_checks, snoop_worst_valid, SNOOP_LOADED);
      if (snoop_checks == 0) tb_error($sformatf("%s: no clean snoop was measured", name));
    end
    edge_finish(name);
  endtask

  task automatic test_edge_flip();
    edge_begin(0, CFG.sets);
    edge_flip_sweep("edge_flip");
    bias_restore();
    edge_finish("edge_flip");
  endtask
