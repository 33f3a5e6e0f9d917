  // register map

  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_AGENT = 12'h004;
  localparam logic [11:0] REG_STATUS = 12'h008;
  localparam logic [11:0] REG_WINDOW_LO = 12'h010;
  localparam logic [11:0] REG_WINDOW_HI = 12'h014;
  localparam logic [11:0] REG_MAINT_START_LO = 12'h020;
  localparam logic [11:0] REG_MAINT_START_HI = 12'h024;
  localparam logic [11:0] REG_MAINT_END_LO = 12'h028;
  localparam logic [11:0] REG_MAINT_END_HI = 12'h02c;
  localparam logic [11:0] REG_MAINT_CMD = 12'h030;
  localparam logic [11:0] REG_MAINT_STATUS = 12'h034;
  localparam logic [11:0] REG_FLIP_PAGE = 12'h040;
  localparam logic [11:0] REG_FLIP_CMD = 12'h044;
  localparam logic [11:0] REG_FLIP_STATUS = 12'h048;
  localparam logic [11:0] REG_ERR_STATUS = 12'h050;
  localparam logic [11:0] REG_ERR_ADDR_LO = 12'h054;
  localparam logic [11:0] REG_ERR_ADDR_HI = 12'h058;
  localparam logic [11:0] REG_ERR_COUNT = 12'h05c;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h060;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h064;
  localparam logic [11:0] REG_CNT_BASE = 12'h100;
  localparam int COUNTERS = 12;
  localparam string COUNTER_NAMES[COUNTERS] = '{"hits", "misses", "host fills", "memory fills", "host write-backs",
                                                "memory write-backs", "upgrades", "snoops", "snoop data",
                                                "victim hits", "flips", "errors"};

  localparam logic [31:0] IRQ_ERROR = 32'h1;
  localparam logic [31:0] IRQ_MAINT_DONE = 32'h2;
  localparam logic [31:0] IRQ_FLIP_DONE = 32'h4;
  localparam logic [31:0] IRQ_FLIP_REFUSED = 32'h8;

  localparam logic [31:0] CMD_FLUSH = 32'h1;
  localparam logic [31:0] CMD_INVAL = 32'h2;

  // the device window sits at 0x1_3000_0000 so that both base fields are non-zero
  localparam logic [31:0] WINDOW_LO_VALUE = 32'h3000_0001;
  localparam logic [31:0] WINDOW_HI_VALUE = 32'h0000_0001;
  localparam int WINDOW_LINE = 32'h130_0000;

  typedef struct {
    logic [11:0] addr;
    logic [31:0] writable;
    bit          read_only;
  } reg_info_t;

  function automatic int page_line(input int page, input int index);
    return WINDOW_LINE + 16 * page + index;
  endfunction

  // mapped registers and write masks, write-one-to-clear ones listed as read-only
  function automatic void register_list(ref reg_info_t list[$]);
    list.delete();
    list.push_back('{REG_ID, 32'h0, 1});
    list.push_back('{REG_AGENT, 32'h0, 1});
    list.push_back('{REG_STATUS, 32'h0, 1});
    list.push_back('{REG_WINDOW_LO, 32'hf000_0001, 0});
    list.push_back('{REG_WINDOW_HI, 32'h0000_ffff, 0});
    list.push_back('{REG_MAINT_START_LO, 32'hffff_ff00, 0});
    list.push_back('{REG_MAINT_START_HI, 32'h0000_ffff, 0});
    list.push_back('{REG_MAINT_END_LO, 32'hffff_ff00, 0});
    list.push_back('{REG_MAINT_END_HI, 32'h0000_ffff, 0});
    list.push_back('{REG_MAINT_CMD, 32'h0, 0});
    list.push_back('{REG_MAINT_STATUS, 32'h0, 1});
    list.push_back('{REG_FLIP_PAGE, 32'h0000_ffff, 0});
    list.push_back('{REG_FLIP_CMD, 32'h0, 0});
    list.push_back('{REG_FLIP_STATUS, 32'h0, 1});
    list.push_back('{REG_ERR_STATUS, 32'h0, 1});
    list.push_back('{REG_ERR_ADDR_LO, 32'h0, 1});
    list.push_back('{REG_ERR_ADDR_HI, 32'h0, 1});
    list.push_back('{REG_ERR_COUNT, 32'h0, 1});
    list.push_back('{REG_IRQ_ENABLE, 32'h0000_000f, 0});
    list.push_back('{REG_IRQ_STATUS, 32'h0, 1});
    for (int i = 0; i < 2 * COUNTERS; i++) list.push_back('{12'(REG_CNT_BASE + 4 * i), 32'h0, 1});
  endfunction

  function automatic logic [31:0] reset_value(input int inst, input logic [11:0] addr);
    case (addr)
      REG_ID: return BK_ID_VALUE;
      REG_AGENT: return 32'(inst);
      REG_STATUS: return 32'h1;
      default: return 32'h0;
    endcase
  endfunction

  // bias shadow for the memory model and the host request checks
  logic [31:0] shadow_window_lo[AGENTS];
  logic [31:0] shadow_window_hi[AGENTS];
  int shadow_flip_page[AGENTS];
  int shadow_flip_pending[AGENTS] = '{default: -1};

  function automatic void shadow_reset();
    for (int inst = 0; inst < AGENTS; inst++) begin
      shadow_window_lo[inst] = '0;
      shadow_window_hi[inst] = '0;
      shadow_flip_page[inst] = 0;
      shadow_flip_pending[inst] = -1;
      window_on[inst] = 0;
      page_bias[inst].delete();
    end
  endfunction

  function automatic void shadow_write(input int inst, input logic [11:0] addr, input logic [31:0] value);
    case ({addr[11:2], 2'b00})
      REG_WINDOW_LO, REG_WINDOW_HI: begin
        if ({addr[11:2], 2'b00} == REG_WINDOW_LO) shadow_window_lo[inst] = value;
        else shadow_window_hi[inst] = value;
        window_on[inst] = shadow_window_lo[inst][0];
        window_base = {shadow_window_hi[inst][15:0], shadow_window_lo[inst][31:28]};
      end
      REG_FLIP_PAGE: shadow_flip_page[inst] = int'(value[15:0]);
      REG_FLIP_CMD: begin
        page_bias_e now;
        if (!value[0] || !window_on[inst] || shadow_flip_pending[inst] >= 0) return;
        now = page_bias[inst].exists(shadow_flip_page[inst]) ? page_bias[inst][shadow_flip_page[inst]] : PAGE_HOST;
        if (value[1] && now == PAGE_HOST) page_bias[inst][shadow_flip_page[inst]] = PAGE_TO_DEVICE;
        if (!value[1] && now == PAGE_DEVICE) page_bias[inst][shadow_flip_page[inst]] = PAGE_TO_HOST;
        shadow_flip_pending[inst] = shadow_flip_page[inst];
      end
      default: ;
    endcase
  endfunction

  function automatic void shadow_read(input int inst, input logic [11:0] addr, input logic [31:0] value);
    int page;
    if ({addr[11:2], 2'b00} != REG_FLIP_STATUS || !value[1] || shadow_flip_pending[inst] < 0) return;
    page = shadow_flip_pending[inst];
    if (page_bias[inst].exists(page) && page_bias[inst][page] == PAGE_TO_DEVICE) page_bias[inst][page] = PAGE_DEVICE;
    if (page_bias[inst].exists(page) && page_bias[inst][page] == PAGE_TO_HOST) page_bias[inst][page] = PAGE_HOST;
    shadow_flip_pending[inst] = -1;
  endfunction

  // register access

  task automatic reg_read(input int inst, input logic [11:0] addr, output logic [31:0] value);
    read_reg(inst, addr, value);
    shadow_read(inst, addr, value);
  endtask

  task automatic reg_write(input int inst, input logic [11:0] addr, input logic [31:0] value);
    logic [31:0] unused;
    bit error;
    apb(inst, 1, addr, value, unused, error);
    if (!error) shadow_write(inst, addr, value);
    if (error) tb_error($sformatf("apb %0d: write of 0x%08h to 0x%03h completed with PSLVERR", inst, value, addr));
  endtask

  task automatic reg_expect(input int inst, input logic [11:0] addr, input logic [31:0] expected,
                            input logic [31:0] mask, input string what);
    logic [31:0] value;
    reg_read(inst, addr, value);
    if ((value & mask) != (expected & mask))
      tb_error($sformatf("apb %0d: %s, 0x%03h reads 0x%08h, expected 0x%08h under mask 0x%08h", inst, what,
                         addr, value, expected, mask));
  endtask

  task automatic reg_poll(input int inst, input logic [11:0] addr, input logic [31:0] mask, input longint limit,
                          input string what, output logic [31:0] value);
    longint start;
    start = cycle;
    reg_read(inst, addr, value);
    while ((value & mask) == 0) begin
      if (cycle - start > limit) begin
        tb_error($sformatf("apb %0d: %s not seen within %0d cycles (0x%03h reads 0x%08h)", inst, what, limit, addr,
                           value));
        return;
      end
      wait_cycles(8);
      reg_read(inst, addr, value);
    end
  endtask

  task automatic check_reset_values(input int inst, input bit counters, input string when);
    reg_info_t list[$];
    register_list(list);
    foreach (list[i]) begin
      if (!counters && list[i].addr >= REG_CNT_BASE) continue;
      reg_expect(inst, list[i].addr, reset_value(inst, list[i].addr), '1, $sformatf("reset value %s", when));
    end
  endtask

  task automatic counter_read(input int inst, input int index, output longint value);
    logic [31:0] low;
    logic [31:0] high;
    reg_read(inst, 12'(REG_CNT_BASE + 8 * index), low);
    reg_read(inst, 12'(REG_CNT_BASE + 8 * index + 4), high);
    value = longint'({high, low});
  endtask

  task automatic set_range(input int inst, input longint first, input longint last);
    reg_write(inst, REG_MAINT_START_LO, 32'(first << 8));
    reg_write(inst, REG_MAINT_START_HI, 32'(first >> 24) & 32'hffff);
    reg_write(inst, REG_MAINT_END_LO, 32'(last << 8));
    reg_write(inst, REG_MAINT_END_HI, 32'(last >> 24) & 32'hffff);
  endtask

  task automatic open_window(input int inst);
    reg_write(inst, REG_WINDOW_HI, WINDOW_HI_VALUE);
    reg_write(inst, REG_WINDOW_LO, WINDOW_LO_VALUE);
  endtask

  // a flip that must be accepted: busy at once, then done
  task automatic flip_page(input int inst, input int page, input bit to_device, input longint limit);
    logic [31:0] value;
    reg_write(inst, REG_FLIP_PAGE, 32'(page));
    reg_write(inst, REG_FLIP_CMD, {30'b0, to_device, 1'b1});
    reg_poll(inst, REG_FLIP_STATUS, 32'h2, limit, $sformatf("flip of page %0d done", page), value);
    if (value[2]) tb_error($sformatf("apb %0d: flip of page %0d refused, FLIP_STATUS 0x%08h", inst, page, value));
    reg_write(inst, REG_FLIP_STATUS, 32'h2);
    reg_expect(inst, REG_FLIP_STATUS, 32'h0, 32'h7, "FLIP_STATUS after clearing done");
  endtask

  // traffic seen at the ports

  typedef struct {
    int     agent;
    bk_hreq_op_e op;
    longint line;
    logic [3:0] mask;
    bit     nodata;
    longint at;
  } req_rec_t;

  typedef struct {
    longint line;
    longint at;
  } line_rec_t;

  longint seen_eng_sectors[AGENTS];
  longint seen_eng_err_beats[AGENTS];
  longint seen_read_sectors[AGENTS];
  longint seen_upgrade_sectors[AGENTS];
  longint seen_grant_sectors[AGENTS];
  longint seen_grant_errors[AGENTS];
  longint seen_grant_error_sectors[AGENTS];
  longint seen_wb_sectors[AGENTS];
  longint seen_snoops[AGENTS];
  longint seen_snoop_data[AGENTS];
  longint seen_wbpend[AGENTS];
  longint seen_ar_low[AGENTS];
  longint seen_ar_high[AGENTS];
  longint seen_r_ok_low[AGENTS];
  longint seen_r_ok_high[AGENTS];
  longint seen_r_err_bursts[AGENTS];
  longint seen_r_err_beats[AGENTS];
  longint seen_w_dirty[AGENTS];
  longint seen_b_err[AGENTS];
  longint seen_flip_messages[AGENTS];
  longint other_errors[AGENTS];
  longint tracked_reads[AGENTS];
  req_rec_t seen_req_log[$];
  line_rec_t seen_ar_log[AGENTS][$];
  line_rec_t seen_aw_log[AGENTS][$];

  longint wb_open[AGENTS][int];
  longint aw_open[AGENTS][int];
  longint wb_open_at[AGENTS][int];
  longint aw_open_at[AGENTS][int];
  logic [7:0] ar_len[AGENTS][int][$];
  longint snoop_line[AGENTS][int];
  int eng_flits_left[ENGINES];
  bit req_in_msg[AGENTS];
  bit srsp_in_msg[AGENTS];
  int r_beat[AGENTS][int];
  bit r_burst_err[AGENTS][int];

  // walk under check
  bit maint_watch[AGENTS];
  bit maint_traffic[AGENTS];
  longint maint_cmd_cycle[AGENTS];
  longint maint_first[AGENTS];
  longint maint_last[AGENTS];
  longint maint_irq_cycle[AGENTS];
  logic irq_before[AGENTS];

  function automatic void clear_seen();
    for (int a = 0; a < AGENTS; a++) begin
      seen_eng_sectors[a] = 0;
      seen_eng_err_beats[a] = 0;
      seen_read_sectors[a] = 0;
      seen_upgrade_sectors[a] = 0;
      seen_grant_sectors[a] = 0;
      dropped_grant_sectors[a] = 0;
      seen_grant_errors[a] = 0;
      seen_grant_error_sectors[a] = 0;
      seen_wb_sectors[a] = 0;
      seen_snoops[a] = 0;
      seen_snoop_data[a] = 0;
      seen_wbpend[a] = 0;
      seen_ar_low[a] = 0;
      seen_ar_high[a] = 0;
      seen_r_ok_low[a] = 0;
      seen_r_ok_high[a] = 0;
      seen_r_err_bursts[a] = 0;
      seen_r_err_beats[a] = 0;
      seen_w_dirty[a] = 0;
      seen_b_err[a] = 0;
      seen_flip_messages[a] = 0;
      other_errors[a] = 0;
      tracked_reads[a] = 0;
      seen_ar_log[a].delete();
      seen_aw_log[a].delete();
      wb_open[a].delete();
      aw_open[a].delete();
      wb_open_at[a].delete();
      aw_open_at[a].delete();
      ar_len[a].delete();
      snoop_line[a].delete();
      req_in_msg[a] = 0;
      srsp_in_msg[a] = 0;
      r_beat[a].delete();
      r_burst_err[a].delete();
      maint_watch[a] = 0;
      maint_traffic[a] = 0;
    end
    seen_req_log.delete();
    for (int key = 0; key < ENGINES; key++) eng_flits_left[key] = 0;
  endfunction

  function automatic bit in_range(input int a, input longint line);
    return line >= maint_first[a] && line <= maint_last[a];
  endfunction

  function automatic void see_engine(input int a, input int port, input bk_eng_req_t flit);
    tb_req_t request;
    int key;
    key = a * BK_PORTS + port;
    if (eng_flits_left[key] > 0) begin
      eng_flits_left[key]--;
      return;
    end
    request = '0;
    request.opcode = flit.opcode;
    request.addr = flit.addr;
    request.len = flit.len;
    eng_flits_left[key] = request_flits(request) - 1;
    if (flit.opcode <= 3'd3 && flit.len != 0 && int'(flit.addr[7:0]) + int'(flit.len) <= 256)
      seen_eng_sectors[a] += longint'(bk_popcount4(bk_sector_mask(flit.addr[7:0], flit.len)));
  endfunction

  function automatic void see_host_request(input int a, input bk_hreq_flit_t flit);
    if (!req_in_msg[a]) begin
      seen_req_log.push_back('{agent: a, op: flit.op, line: longint'(flit.line), mask: flit.mask,
                               nodata: flit.nodata, at: cycle});
      case (flit.op)
        BK_HREQ_RD_SHARED, BK_HREQ_RD_OWN: seen_read_sectors[a] += longint'(bk_popcount4(flit.mask));
        BK_HREQ_UPGRADE: begin
          if (!flit.nodata) seen_upgrade_sectors[a] += longint'(bk_popcount4(flit.mask));
          else seen_flip_messages[a]++;
        end
        BK_HREQ_RELEASE: seen_flip_messages[a]++;
        BK_HREQ_WRITEBACK: begin
          seen_wb_sectors[a] += longint'(bk_popcount4(flit.mask));
          wb_open[a][int'(flit.txn)] = longint'(flit.line);
          wb_open_at[a][int'(flit.txn)] = cycle;
        end
        default: ;
      endcase
    end
    req_in_msg[a] = !flit.last;
  endfunction

  function automatic void see_host_response(input int a, input bk_hrsp_flit_t flit);
    if (!flit.last) return;
    if (flit.op == BK_HRSP_WB_ACK) begin
      if (flit.txn < BK_TXN_FLIP_BASE) wb_open[a].delete(int'(flit.txn));
    end else if (flit.status == BK_STATUS_ERR) begin
      seen_grant_errors[a]++;
      seen_grant_error_sectors[a] += longint'(bk_popcount4(flit.granted));
    end else if (flit.txn < BK_TXN_FLIP_BASE) begin
      seen_grant_sectors[a] += longint'(bk_popcount4(flit.granted));
    end
  endfunction

  function automatic void see_snoop_response(input int a, input bk_srsp_flit_t flit);
    if (!srsp_in_msg[a] && flit.op == BK_SRSP_SNOOP) begin
      seen_snoop_data[a] += longint'(bk_popcount4(flit.datamask));
      seen_wbpend[a] += longint'(bk_popcount4(flit.wbpend));
    end
    srsp_in_msg[a] = !flit.last;
  endfunction

  function automatic void see_read_beat(input int a, input bk_axi_r_t beat);
    int id;
    int len;
    id = int'(beat.id);
    if (!ar_len[a].exists(id) || ar_len[a][id].size() == 0) return;
    if (!r_beat[a].exists(id)) r_beat[a][id] = 0;
    if (!r_burst_err[a].exists(id)) r_burst_err[a][id] = 0;
    if (beat.resp != 2'b00) begin
      r_burst_err[a][id] = 1;
      seen_r_err_beats[a]++;
    end
    r_beat[a][id]++;
    if (!beat.last) return;
    len = int'(ar_len[a][id].pop_front());
    if (r_burst_err[a][id]) begin
      seen_r_err_bursts[a]++;
    end else begin
      seen_r_ok_low[a] += (len == 0) ? 1 : 2;
      seen_r_ok_high[a] += longint'(len + 1);
    end
    r_beat[a][id] = 0;
    r_burst_err[a][id] = 0;
  endfunction

  // under engine writes into the range a line brought in after the walker passed its set can be evicted
  // again and still be on its way, so then only the write-backs in progress at the command must be done
  function automatic bit must_be_done(input int a, input longint line, input longint opened);
    return in_range(a, line) && (!maint_traffic[a] || opened < maint_cmd_cycle[a]);
  endfunction

  function automatic void maint_irq_rose(input int a);
    maint_irq_cycle[a] = cycle;
    foreach (wb_open[a][txn])
      if (must_be_done(a, wb_open[a][txn], wb_open_at[a][txn]))
        tb_error($sformatf("agent %0d: maintenance interrupt while the write-back %0d of line 0x%010h is open", a,
                           txn, wb_open[a][txn]));
    foreach (aw_open[a][id])
      if (must_be_done(a, aw_open[a][id], aw_open_at[a][id]))
        tb_error($sformatf("agent %0d: maintenance interrupt while the AXI write %0d of line 0x%010h is open", a,
                           id, aw_open[a][id]));
  endfunction

  for (genvar inst = 0; inst < AGENTS; inst++) begin : g_seen
    /* verilator lint_off BLKSEQ */
    always @(posedge clk) begin
      if (!rst_n) begin
        irq_before[inst] = 1'b0;
      end else begin
        for (int port = 0; port < BK_PORTS; port++) begin
          if (tb_top.g_inst[inst].eng_req_valid[port] && tb_top.g_inst[inst].eng_req_ready[port])
            see_engine(inst, port, tb_top.g_inst[inst].eng_req[port]);
          if (tb_top.g_inst[inst].eng_rsp_valid[port] && tb_top.g_inst[inst].eng_rsp_ready[port] &&
              tb_top.g_inst[inst].eng_rsp[port].status == BK_STATUS_ERR)
            seen_eng_err_beats[inst]++;
        end
        if (tb_top.host_req_valid[inst] && tb_top.host_req_ready[inst]) see_host_request(inst, tb_top.host_req[inst]);
        if (tb_top.host_rsp_valid[inst] && tb_top.host_rsp_ready[inst]) see_host_response(inst, tb_top.host_rsp[inst]);
        if (tb_top.host_snp_valid[inst] && tb_top.host_snp_ready[inst]) begin
          seen_snoops[inst]++;
          snoop_line[inst][int'(tb_top.host_snp[inst].id)] = longint'(tb_top.host_snp[inst].line);
        end
        if (tb_top.host_srsp_valid[inst] && tb_top.host_srsp_ready[inst])
          see_snoop_response(inst, tb_top.host_srsp[inst]);
        if (tb_top.g_inst[inst].axi_ar_valid && tb_top.g_inst[inst].axi_ar_ready) begin
          seen_ar_low[inst] += (tb_top.g_inst[inst].axi_ar.len == 0) ? 1 : 2;
          seen_ar_high[inst] += longint'(tb_top.g_inst[inst].axi_ar.len) + 1;
          ar_len[inst][int'(tb_top.g_inst[inst].axi_ar.id)].push_back(tb_top.g_inst[inst].axi_ar.len);
          seen_ar_log[inst].push_back('{line: longint'(tb_top.g_inst[inst].axi_ar.addr >> 8), at: cycle});
        end
        if (tb_top.g_inst[inst].axi_r_valid && tb_top.g_inst[inst].axi_r_ready)
          see_read_beat(inst, tb_top.g_inst[inst].axi_r);
        if (tb_top.g_inst[inst].axi_aw_valid && tb_top.g_inst[inst].axi_aw_ready) begin
          aw_open[inst][int'(tb_top.g_inst[inst].axi_aw.id)] = longint'(tb_top.g_inst[inst].axi_aw.addr >> 8);
          aw_open_at[inst][int'(tb_top.g_inst[inst].axi_aw.id)] = cycle;
          seen_aw_log[inst].push_back('{line: longint'(tb_top.g_inst[inst].axi_aw.addr >> 8), at: cycle});
        end
        if (tb_top.g_inst[inst].axi_w_valid && tb_top.g_inst[inst].axi_w_ready &&
            tb_top.g_inst[inst].axi_w.strb != 0)
          seen_w_dirty[inst]++;
        if (tb_top.g_inst[inst].axi_b_valid && tb_top.g_inst[inst].axi_b_ready) begin
          aw_open[inst].delete(int'(tb_top.g_inst[inst].axi_b.id));
          if (tb_top.g_inst[inst].axi_b.resp != 2'b00) seen_b_err[inst]++;
        end
        if (tb_top.g_inst[inst].irq && !irq_before[inst] && maint_watch[inst]) maint_irq_rose(inst);
        irq_before[inst] = tb_top.g_inst[inst].irq;
      end
    end
    /* verilator lint_on BLKSEQ */
  end

  // port log queries
  function automatic int requests_for(input int a, input longint line, input longint since);
    int count;
    count = 0;
    foreach (seen_req_log[i])
    if (seen_req_log[i].agent == a && seen_req_log[i].line == line && seen_req_log[i].at >= since &&
        seen_req_log[i].op inside {BK_HREQ_RD_SHARED, BK_HREQ_RD_OWN, BK_HREQ_UPGRADE} && !seen_req_log[i].nodata)
      count++;
    return count;
  endfunction

  function automatic int reads_for(input int a, input longint line, input longint since);
    int count;
    count = 0;
    foreach (seen_ar_log[a][i]) if (seen_ar_log[a][i].line == line && seen_ar_log[a][i].at >= since) count++;
    return count;
  endfunction

  function automatic int writes_for(input int a, input longint line, input longint since);
    int count;
    count = 0;
    foreach (seen_aw_log[a][i]) if (seen_aw_log[a][i].line == line && seen_aw_log[a][i].at >= since) count++;
    return count;
  endfunction

  function automatic void writebacks_for(input int a, input longint line, input longint since,
                                         output int per_sector[4]);
    for (int s = 0; s < 4; s++) per_sector[s] = 0;
    foreach (seen_req_log[i])
    if (seen_req_log[i].agent == a && seen_req_log[i].line == line && seen_req_log[i].at >= since &&
        seen_req_log[i].op == BK_HREQ_WRITEBACK)
      for (int s = 0; s < 4; s++) if (seen_req_log[i].mask[s]) per_sector[s]++;
  endfunction

  task automatic irq_expect(input int inst, input bit level, input string what);
    wait_cycles(2);
    if (irq_level[inst] !== level) tb_error($sformatf("apb %0d: irq is %0b %s", inst, irq_level[inst], what));
  endtask

  task automatic error_expect(input int inst, input logic [31:0] status, input longint addr, input longint count,
                              input string what);
    reg_expect(inst, REG_ERR_STATUS, status, '1, $sformatf("ERR_STATUS %s", what));
    reg_expect(inst, REG_ERR_ADDR_LO, 32'(addr), '1, $sformatf("ERR_ADDR_LO %s", what));
    reg_expect(inst, REG_ERR_ADDR_HI, 32'(addr >> 32), '1, $sformatf("ERR_ADDR_HI %s", what));
    reg_expect(inst, REG_ERR_COUNT, 32'(count), '1, $sformatf("ERR_COUNT %s", what));
  endtask

  // register map, access types and address decoding of one instance
  task automatic check_access(input int inst);
    reg_info_t list[$];
    logic [31:0] value;
    bit error;
    logic [11:0] unmapped[$];
    logic [31:0] patterns[4];
    patterns = '{32'hffff_ffff, 32'ha5a5_a5a5, 32'h5a5a_5a5a, 32'h0};
    register_list(list);
    check_reset_values(inst, 1, "after reset");

    // read-only and write-one-to-clear registers keep their value
    foreach (list[i]) begin
      if (!list[i].read_only) continue;
      reg_write(inst, list[i].addr, ~reset_value(inst, list[i].addr));
      reg_expect(inst, list[i].addr, reset_value(inst, list[i].addr), '1, "read-only register after a write");
    end

    // write-only registers read zero, and commands without their bits do nothing
    reg_write(inst, REG_MAINT_CMD, 32'h0);
    reg_write(inst, REG_MAINT_CMD, 32'hffff_fffc);
    reg_expect(inst, REG_MAINT_CMD, 32'h0, '1, "MAINT_CMD is write-only");
    reg_expect(inst, REG_MAINT_STATUS, 32'h0, '1, "MAINT_STATUS after commands with neither bit");
    reg_expect(inst, REG_STATUS, 32'h1, '1, "STATUS after commands with neither bit");
    reg_write(inst, REG_FLIP_CMD, 32'hffff_fffe);
    reg_expect(inst, REG_FLIP_CMD, 32'h0, '1, "FLIP_CMD is write-only");
    reg_expect(inst, REG_FLIP_STATUS, 32'h0, '1, "FLIP_STATUS after a flip command with go clear");
    reg_expect(inst, REG_ERR_STATUS, 32'h0, '1, "ERR_STATUS after a flip command with go clear");

    // read-write fields
    foreach (list[i]) begin
      if (list[i].read_only || list[i].writable == 0) continue;
      foreach (patterns[p]) begin
        reg_write(inst, list[i].addr, patterns[p]);
        reg_expect(inst, list[i].addr, patterns[p] & list[i].writable, '1, "read-write register");
      end
    end
    reg_write(inst, REG_IRQ_ENABLE, 32'hf);
    irq_expect(inst, 0, "with every interrupt enabled and none pending");
    reg_write(inst, REG_IRQ_ENABLE, 32'h0);

    // apb_paddr[1:0] is ignored
    for (int low = 1; low < 4; low++) reg_expect(inst, 12'(REG_ID + low), BK_ID_VALUE, '1, "ID at an unaligned address");
    reg_write(inst, 12'(REG_WINDOW_HI + 3), 32'h0000_1234);
    reg_expect(inst, REG_WINDOW_HI, 32'h0000_1234, '1, "WINDOW_HI written at an unaligned address");
    reg_write(inst, 12'(REG_WINDOW_HI + 1), 32'h0);
    reg_expect(inst, 12'(REG_WINDOW_HI + 2), 32'h0, '1, "WINDOW_HI cleared at an unaligned address");

    // every write writes the whole register, whatever its strobes
    apb_strobe[inst] = 4'b0001;
    reg_write(inst, REG_MAINT_START_LO, 32'hfedc_ba00);
    apb_strobe[inst] = 4'b0000;
    reg_write(inst, REG_FLIP_PAGE, 32'h0000_8421);
    apb_strobe[inst] = 4'hf;
    reg_expect(inst, REG_MAINT_START_LO, 32'hfedc_ba00, '1, "MAINT_START_LO written with one strobe");
    reg_expect(inst, REG_FLIP_PAGE, 32'h0000_8421, '1, "FLIP_PAGE written without strobes");
    reg_write(inst, REG_MAINT_START_LO, 32'h0);
    reg_write(inst, REG_FLIP_PAGE, 32'h0);

    // unmapped addresses fail, read zero and change nothing
    unmapped = '{12'h00c, 12'h018, 12'h01c, 12'h038, 12'h03c, 12'h04c, 12'h068, 12'h06c, 12'h0fc,
                 12'(REG_CNT_BASE + 8 * COUNTERS), 12'(REG_CNT_BASE + 8 * COUNTERS + 4), 12'h200, 12'h7f0, 12'hffc};
    foreach (unmapped[i]) begin
      apb(inst, 0, unmapped[i], '0, value, error);
      if (!error || value != 0)
        tb_error($sformatf("apb %0d: read of unmapped 0x%03h returned 0x%08h, PSLVERR %0b", inst, unmapped[i], value,
                           error));
      apb(inst, 1, unmapped[i], '1, value, error);
      if (!error) tb_error($sformatf("apb %0d: write to unmapped 0x%03h completed without PSLVERR", inst, unmapped[i]));
    end
    check_reset_values(inst, 1, "after writes to unmapped addresses");

    // both maintenance bits: PSLVERR and no effect
    apb(inst, 1, REG_MAINT_CMD, CMD_FLUSH | CMD_INVAL, value, error);
    if (!error) tb_error($sformatf("apb %0d: MAINT_CMD with both bits set completed without PSLVERR", inst));
    reg_expect(inst, REG_MAINT_STATUS, 32'h0, '1, "MAINT_STATUS after MAINT_CMD with both bits");
    reg_expect(inst, REG_STATUS, 32'h1, '1, "STATUS after MAINT_CMD with both bits");
    reg_expect(inst, REG_ERR_STATUS, 32'h0, '1, "ERR_STATUS after MAINT_CMD with both bits");
  endtask

  // one read miss of a fresh line, answered by the host with status ERR
  task automatic grant_error(input int inst, input int line);
    host_grant_err_pct = 100;
    push(inst * BK_PORTS, request(BK_OP_READ, line, 0, 64));
    wait_idle(wd_bound);
    host_grant_err_pct = 0;
    wait_cycles(20);
  endtask

  task automatic wrong_sector(input int inst, input int line);
    inject_wrong_sector[inst] = 1;
    push(inst * BK_PORTS, request(BK_OP_READ, line, 0, 64));
    wait_idle(wd_bound);
    wait_cycles(20);
  endtask

  task automatic idle_grant(input int inst, input int txn);
    inject_q[inst].push_back('{kind: INJECT_GRANT_IDLE, txn: 8'(txn)});
    wait_cycles(300);
  endtask

  // first-error capture, clearing, the error count and the error interrupt
  task automatic check_errors(input int inst);
    logic [31:0] value;
    longint line_a;
    longint line_b;
    longint count;
    longint counter;
    line_a = BASE_LINE + 3001;
    line_b = BASE_LINE + 3002;
    count = 0;

    grant_error(inst, int'(line_a));
    count++;
    error_expect(inst, 32'h40, line_a << 8, count, "after a grant error");
    reg_expect(inst, REG_IRQ_STATUS, IRQ_ERROR, '1, "IRQ_STATUS after a grant error");
    irq_expect(inst, 0, "after an error with the error interrupt disabled");
    reg_write(inst, REG_IRQ_ENABLE, IRQ_MAINT_DONE | IRQ_FLIP_DONE | IRQ_FLIP_REFUSED);
    irq_expect(inst, 0, "with only the other interrupts enabled");
    reg_write(inst, REG_IRQ_ENABLE, IRQ_ERROR);
    irq_expect(inst, 1, "after enabling a pending error interrupt");

    // later errors add their bits and keep the first address; a dropped grant is one error however many sectors it names
    inject_granted[inst] = 4'hf;
    idle_grant(inst, 100);
    inject_granted[inst] = 4'b0001;
    count++;
    error_expect(inst, 32'h42, line_a << 8, count, "after a grant error and a four-sector grant for an idle id");
    reg_read(inst, REG_ERR_COUNT, value);
    count = longint'(value);
    wrong_sector(inst, int'(line_b));
    count++;
    error_expect(inst, 32'h46, line_a << 8, count, "after a third error");
    reg_write(inst, REG_ERR_STATUS, 32'h2);
    error_expect(inst, 32'h44, line_a << 8, count, "after clearing bit 1");
    reg_write(inst, REG_ERR_STATUS, 32'h0);
    error_expect(inst, 32'h44, line_a << 8, count, "after writing zero");
    reg_write(inst, REG_ERR_STATUS, 32'hffff_ffff);
    error_expect(inst, 32'h0, line_a << 8, count, "after clearing every bit");
    irq_expect(inst, 1, "after clearing ERR_STATUS, which leaves IRQ_STATUS");
    reg_write(inst, REG_IRQ_STATUS, 32'h1);
    reg_expect(inst, REG_IRQ_STATUS, 32'h0, '1, "IRQ_STATUS after clearing bit 0");
    irq_expect(inst, 0, "after clearing IRQ_STATUS");

    // the next error after a clear records its own address
    wrong_sector(inst, int'(line_b + 16));
    count++;
    error_expect(inst, 32'h4, (line_b + 16) << 8, count, "after an error that follows a clear");
    irq_expect(inst, 1, "after an error with the error interrupt enabled");
    reg_write(inst, REG_ERR_STATUS, 32'h4);
    idle_grant(inst, 101);
    count++;
    error_expect(inst, 32'h2, 0, count, "after an error without an address that follows a clear");
    reg_write(inst, REG_ERR_STATUS, 32'h2);
    wrong_sector(inst, int'(line_b + 32));
    count++;
    error_expect(inst, 32'h4, (line_b + 32) << 8, count, "after a third error that follows a clear");
    reg_write(inst, REG_ERR_STATUS, 32'h4);
    reg_write(inst, REG_IRQ_STATUS, 32'h1);
    irq_expect(inst, 0, "after clearing every error");
    counter_read(inst, 11, counter);
    if (counter != count) tb_error($sformatf("apb %0d: error counter reads %0d, ERR_COUNT %0d", inst, counter, count));
    reg_write(inst, REG_IRQ_ENABLE, 32'h0);
  endtask

  // maintenance status, the range registers while busy, refusal and the maintenance interrupt
  task automatic check_maint_regs(input int inst);
    logic [31:0] value;
    bit error;
    for (int i = 0; i < 64; i++) push(inst * BK_PORTS + i % 4, request(BK_OP_WRITE, BASE_LINE + 4000 + i, 0, 256));
    wait_idle(wd_bound);

    // an empty range completes at once and raises only its own status bits
    set_range(inst, BASE_LINE + 4100, BASE_LINE + 4000);
    reg_write(inst, REG_MAINT_CMD, CMD_FLUSH);
    reg_poll(inst, REG_MAINT_STATUS, 32'h2, 2000, "empty flush done", value);
    reg_expect(inst, REG_MAINT_STATUS, 32'h2, '1, "MAINT_STATUS after an empty flush");
    reg_expect(inst, REG_IRQ_STATUS, IRQ_MAINT_DONE, '1, "IRQ_STATUS after an empty flush");
    irq_expect(inst, 0, "after maintenance done with its interrupt disabled");
    reg_write(inst, REG_IRQ_ENABLE, IRQ_MAINT_DONE);
    irq_expect(inst, 1, "after enabling a pending maintenance interrupt");
    reg_write(inst, REG_MAINT_STATUS, 32'h3);
    reg_expect(inst, REG_MAINT_STATUS, 32'h0, '1, "MAINT_STATUS after clearing done");
    irq_expect(inst, 1, "after clearing MAINT_STATUS.done, which leaves IRQ_STATUS");
    reg_write(inst, REG_IRQ_STATUS, IRQ_MAINT_DONE);
    irq_expect(inst, 0, "after clearing the maintenance interrupt");

    // a flush of the whole address space with dirty lines to write back
    set_range(inst, 0, (longint'(1) << 40) - 1);
    reg_write(inst, REG_MAINT_CMD, CMD_FLUSH);
    reg_expect(inst, REG_MAINT_STATUS, 32'h1, '1, "MAINT_STATUS right after a flush command");
    reg_expect(inst, REG_STATUS, 32'h3, '1, "STATUS right after a flush command");
    reg_write(inst, REG_MAINT_START_LO, 32'h1234_5600);
    reg_write(inst, REG_MAINT_START_HI, 32'h0000_0042);
    reg_write(inst, REG_MAINT_END_LO, 32'h0000_0000);
    reg_write(inst, REG_MAINT_END_HI, 32'h0000_0000);
    apb(inst, 1, REG_MAINT_CMD, CMD_FLUSH | CMD_INVAL, value, error);
    if (!error) tb_error($sformatf("apb %0d: MAINT_CMD with both bits set while busy completed without PSLVERR", inst));
    reg_write(inst, REG_MAINT_CMD, 32'h0);
    reg_expect(inst, REG_MAINT_STATUS, 32'h1, '1, "MAINT_STATUS after commands without exactly one bit while busy");
    reg_write(inst, REG_MAINT_CMD, CMD_INVAL);
    reg_expect(inst, REG_MAINT_STATUS, 32'h5, '1, "MAINT_STATUS after a command while busy");
    reg_expect(inst, REG_IRQ_STATUS, 32'h0, '1, "IRQ_STATUS after a refused maintenance command");
    reg_expect(inst, REG_MAINT_START_LO, 32'h0, '1, "MAINT_START_LO written while busy");
    reg_expect(inst, REG_MAINT_START_HI, 32'h0, '1, "MAINT_START_HI written while busy");
    reg_expect(inst, REG_MAINT_END_LO, 32'hffff_ff00, '1, "MAINT_END_LO written while busy");
    reg_expect(inst, REG_MAINT_END_HI, 32'h0000_ffff, '1, "MAINT_END_HI written while busy");
    reg_write(inst, REG_MAINT_STATUS, 32'h1);
    reg_expect(inst, REG_MAINT_STATUS, 32'h5, '1, "MAINT_STATUS after writing its busy bit");
    reg_poll(inst, REG_MAINT_STATUS, 32'h2, 20 * wd_bound, "flush done", value);
    irq_expect(inst, 1, "after a flush with the maintenance interrupt enabled");
    reg_expect(inst, REG_MAINT_STATUS, 32'h6, '1, "MAINT_STATUS after the flush");
    reg_expect(inst, REG_STATUS, 32'h1, '1, "STATUS after the flush");
    if (host_wb_sectors[inst] < 64 * 4)
      tb_error($sformatf("apb %0d: flush of every line wrote back %0d sectors of 256 dirty ones", inst,
                         host_wb_sectors[inst]));
    reg_write(inst, REG_MAINT_STATUS, 32'h4);
    reg_expect(inst, REG_MAINT_STATUS, 32'h2, '1, "MAINT_STATUS after clearing refused");
    reg_write(inst, REG_MAINT_STATUS, 32'h2);
    reg_write(inst, REG_IRQ_STATUS, 32'hf);
    irq_expect(inst, 0, "after clearing the maintenance interrupt");
    reg_write(inst, REG_IRQ_ENABLE, 32'h0);
    set_range(inst, 0, 0);
  endtask

  // flip refusal, busy, the copy of FLIP_PAGE, flips without a change, and the flip interrupts
  task automatic check_flip_regs(input int inst, input longint errors_before);
    logic [31:0] value;
    longint flips;
    longint errors;
    longint since;
    int page;
    int other;
    page = 5;
    other = 6;

    reg_write(inst, REG_IRQ_ENABLE, IRQ_FLIP_REFUSED);
    reg_write(inst, REG_FLIP_PAGE, 32'(page));
    reg_write(inst, REG_FLIP_CMD, 32'h3);
    reg_expect(inst, REG_FLIP_STATUS, 32'h4, '1, "FLIP_STATUS after a flip with the window disabled");
    reg_expect(inst, REG_ERR_STATUS, 32'h200, '1, "ERR_STATUS after a refused flip");
    reg_expect(inst, REG_IRQ_STATUS, IRQ_FLIP_REFUSED | IRQ_ERROR, '1, "IRQ_STATUS after a refused flip");
    reg_expect(inst, REG_ERR_ADDR_LO, 32'h0, '1, "ERR_ADDR_LO after a refused flip");
    reg_expect(inst, REG_ERR_ADDR_HI, 32'h0, '1, "ERR_ADDR_HI after a refused flip");
    irq_expect(inst, 1, "after a refused flip with its interrupt enabled");
    reg_write(inst, REG_FLIP_STATUS, 32'h4);
    reg_write(inst, REG_ERR_STATUS, 32'h200);
    reg_write(inst, REG_IRQ_STATUS, IRQ_FLIP_REFUSED);
    irq_expect(inst, 0, "after clearing the flip refusal, with the error bit pending but disabled");
    reg_write(inst, REG_IRQ_STATUS, IRQ_ERROR);

    // flip to device bias
    open_window(inst);
    reg_write(inst, REG_IRQ_ENABLE, IRQ_FLIP_DONE);
    since = cycle;
    reg_write(inst, REG_FLIP_PAGE, 32'(page));
    reg_write(inst, REG_FLIP_CMD, 32'h3);
    reg_expect(inst, REG_FLIP_STATUS, 32'h1, '1, "FLIP_STATUS right after a flip command");
    reg_expect(inst, REG_STATUS, 32'h5, '1, "STATUS right after a flip command");
    reg_write(inst, REG_FLIP_PAGE, 32'(other));
    reg_expect(inst, REG_FLIP_PAGE, 32'(other), '1, "FLIP_PAGE written during a flip");
    reg_write(inst, REG_FLIP_CMD, 32'h2);
    reg_expect(inst, REG_FLIP_STATUS, 32'h1, '1, "FLIP_STATUS after a flip command with go clear while busy");
    reg_write(inst, REG_FLIP_CMD, 32'h1);
    reg_expect(inst, REG_FLIP_STATUS, 32'h5, '1, "FLIP_STATUS after a flip command while busy");
    reg_expect(inst, REG_ERR_STATUS, 32'h200, '1, "ERR_STATUS after a flip command while busy");
    reg_poll(inst, REG_FLIP_STATUS, 32'h2, 4 * wd_bound, "flip to device bias done", value);
    reg_expect(inst, REG_FLIP_STATUS, 32'h6, '1, "FLIP_STATUS after the flip");
    reg_expect(inst, REG_STATUS, 32'h1, '1, "STATUS after the flip");
    reg_expect(inst, REG_IRQ_STATUS, IRQ_FLIP_DONE | IRQ_FLIP_REFUSED | IRQ_ERROR, '1, "IRQ_STATUS after the flip");
    irq_expect(inst, 1, "after a flip with the flip interrupt enabled");
    reg_write(inst, REG_FLIP_STATUS, 32'h6);
    reg_write(inst, REG_ERR_STATUS, 32'h200);
    reg_write(inst, REG_IRQ_STATUS, 32'hf);
    irq_expect(inst, 0, "after clearing the flip interrupts");
    counter_read(inst, 10, flips);
    if (flips != 1) tb_error($sformatf("apb %0d: flip counter reads %0d after one flip", inst, flips));

    // the page copied at the command is in device bias, the one written later is not
    push(inst * BK_PORTS, request(BK_OP_READ, page_line(page, 3), 0, 256));
    push(inst * BK_PORTS, request(BK_OP_READ, page_line(other, 3), 0, 256));
    wait_idle(wd_bound);
    if (reads_for(inst, page_line(page, 3), since) != 1 || requests_for(inst, page_line(page, 3), since) != 0)
      tb_error($sformatf("apb %0d: a read of flipped page %0d was not served from device memory (%0d AXI reads, %0d host requests)",
                         inst, page, reads_for(inst, page_line(page, 3), since), requests_for(inst, page_line(page, 3), since)));
    if (reads_for(inst, page_line(other, 3), since) != 0 || requests_for(inst, page_line(other, 3), since) != 1)
      tb_error($sformatf("apb %0d: a read of page %0d, written to FLIP_PAGE during the flip, left host bias", inst,
                         other));

    // flips without a change are not counted
    flip_page(inst, page, 1, 4 * wd_bound);
    counter_read(inst, 10, flips);
    if (flips != 1) tb_error($sformatf("apb %0d: flip counter reads %0d after a flip without a change", inst, flips));
    flip_page(inst, page, 0, 4 * wd_bound);
    counter_read(inst, 10, flips);
    if (flips != 2) tb_error($sformatf("apb %0d: flip counter reads %0d after the flip back", inst, flips));
    since = cycle;
    push(inst * BK_PORTS, request(BK_OP_READ, page_line(page, 3), 0, 256));
    wait_idle(wd_bound);
    if (reads_for(inst, page_line(page, 3), since) != 0 || requests_for(inst, page_line(page, 3), since) != 1)
      tb_error($sformatf("apb %0d: a read of page %0d after the flip back was not sent to the host", inst, page));
    reg_write(inst, REG_IRQ_STATUS, 32'hf);
    reg_write(inst, REG_IRQ_ENABLE, 32'h0);
    reg_write(inst, REG_WINDOW_LO, 32'h0);
    reg_write(inst, REG_WINDOW_HI, 32'h0);
    counter_read(inst, 11, errors);
    reg_expect(inst, REG_ERR_COUNT, 32'(errors), '1, "ERR_COUNT against the error counter");
    if (errors != errors_before + 2)
      tb_error($sformatf("apb %0d: error counter reads %0d after two refused flips, %0d before", inst, errors,
                         errors_before));
  endtask

  // counter halves and write attempts
  task automatic check_counters_read(input int inst);
    logic [31:0] value;
    longint counter;
    for (int i = 0; i < COUNTERS; i++) begin
      reg_expect(inst, 12'(REG_CNT_BASE + 8 * i + 4), 32'h0, '1, "CNT_HI before its CNT_LO");
      counter_read(inst, i, counter);
      if (counter < 0 || counter > 32'hffff_ffff)
        tb_error($sformatf("apb %0d: counter %0d reads 0x%016h", inst, i, counter));
      reg_write(inst, 12'(REG_CNT_BASE + 8 * i), 32'hffff_ffff);
      reg_read(inst, 12'(REG_CNT_BASE + 8 * i), value);
      if (longint'(value) < counter)
        tb_error($sformatf("apb %0d: counter %0d went back from %0d to %0d after a write", inst, i, counter, value));
    end
  endtask

  task automatic test_registers();
    longint errors;
    clear_seen();
    shadow_reset();
    for (int inst = 0; inst < AGENTS; inst++) check_access(inst);
    check_errors(0);
    counter_read(0, 11, errors);
    check_maint_regs(0);
    check_flip_regs(0, errors);
    test_smoke();
    for (int inst = 0; inst < AGENTS; inst++) check_counters_read(inst);
  endtask

  // maintenance

  localparam int MAINT_PAGE = 9;

  // an invalidate may drop the stores to the device-bias lines of the range at any point of its walk
  function automatic void allow_drops(input bit on);
    for (int i = 0; i < 8; i++)
    for (int s = 0; s < 4; s++) bk_dpi_set_droppable(sector_key(line_of(page_line(MAINT_PAGE, i)), s), int'(on));
  endfunction

  task automatic maint_start(input int inst, input longint first, input longint last, input logic [31:0] command);
    maint_first[inst] = first;
    maint_last[inst] = last;
    maint_irq_cycle[inst] = -1;
    maint_cmd_cycle[inst] = cycle;
    maint_watch[inst] = 1;
    reg_write(inst, REG_IRQ_ENABLE, IRQ_MAINT_DONE);
    set_range(inst, first, last);
    reg_write(inst, REG_MAINT_CMD, command);
  endtask

  // wait for the maintenance interrupt
  task automatic maint_wait(input int inst, input longint limit, input logic [31:0] status);
    longint start;
    start = cycle;
    while (maint_irq_cycle[inst] < 0) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        tb_error($sformatf("apb %0d: maintenance not done after %0d cycles", inst, limit));
        break;
      end
    end
    maint_watch[inst] = 0;
    reg_expect(inst, REG_MAINT_STATUS, status, '1, "MAINT_STATUS at the maintenance interrupt");
    reg_expect(inst, REG_STATUS, 32'h1, '1, "STATUS at the maintenance interrupt");
    reg_write(inst, REG_MAINT_STATUS, 32'h6);
    reg_write(inst, REG_IRQ_STATUS, IRQ_MAINT_DONE);
    reg_write(inst, REG_IRQ_ENABLE, 32'h0);
  endtask

  // a full-line read that must miss (present = 0) or hit (present = 1)
  task automatic expect_present(input int inst, input int line, input bit device, input bit present, input string what);
    longint since;
    int misses;
    since = cycle;
    push(inst * BK_PORTS, request(BK_OP_READ, line, 0, 256));
    wait_port(inst * BK_PORTS, wd_bound);
    misses = device ? reads_for(inst, line, since) : requests_for(inst, line, since);
    if (present && misses != 0)
      tb_error($sformatf("agent %0d: line 0x%010h %s missed", inst, line, what));
    if (!present && misses == 0)
      tb_error($sformatf("agent %0d: line 0x%010h %s was still cached", inst, line, what));
  endtask

  task automatic test_maint(input bit invalidate);
    logic [31:0] command;
    logic [31:0] value;
    logic [3:0] dirty[int];
    longint first;
    longint last;
    longint since;
    int per_sector[4];
    eng_cfg_t config_new;
    command = invalidate ? CMD_INVAL : CMD_FLUSH;
    first = BASE_LINE + 256;
    last = page_line(MAINT_PAGE, 7);
    clear_seen();
    shadow_reset();
    open_window(0);
    flip_page(0, MAINT_PAGE, 1, 4 * wd_bound);

    // dirty and clean lines inside the range, dirty lines below and above it
    for (int i = 0; i < 96; i++) begin
      int line;
      line = int'(first) + 5 * i;
      dirty[line] = 4'((i % 15) + 1);
      for (int s = 0; s < 4; s++) if (dirty[line][s]) push(i % 4, request(BK_OP_WRITE, line, 64 * s, 64));
      if (i % 3 == 0) push(i % 4, request(BK_OP_READ, line, 0, 256));
    end
    for (int i = 0; i < 32; i++) push(i % 4, request(BK_OP_WRITE, BASE_LINE + 100 + i, 0, 256));
    for (int i = 0; i < 16; i++) push(i % 4, request(BK_OP_WRITE, page_line(MAINT_PAGE, i), 0, 256));
    wait_idle(wd_bound);

    // quiet walk
    since = cycle;
    maint_start(0, first, last, command);
    maint_wait(0, 20 * wd_bound, 32'h2);
    foreach (dirty[line]) begin
      writebacks_for(0, line, since, per_sector);
      for (int s = 0; s < 4; s++)
      if (per_sector[s] != int'(dirty[line][s]))
        tb_error($sformatf("agent 0: sector %0d of line 0x%010h written back %0d times, dirty %0b", s, line,
                           per_sector[s], dirty[line][s]));
    end
    for (int i = 0; i < 32; i++) begin
      writebacks_for(0, BASE_LINE + 100 + i, since, per_sector);
      if (per_sector.sum() != 0)
        tb_error($sformatf("agent 0: line 0x%010h below the range written back", BASE_LINE + 100 + i));
    end
    for (int i = 0; i < 16; i++) begin
      int writes;
      writes = writes_for(0, page_line(MAINT_PAGE, i), since);
      if (i < 8 && !invalidate && writes != 1)
        tb_error($sformatf("agent 0: device line 0x%010h in the range written %0d times by a flush",
                           page_line(MAINT_PAGE, i), writes));
      if ((i >= 8 || invalidate) && writes != 0)
        tb_error($sformatf("agent 0: device line 0x%010h written %0d times by %s", page_line(MAINT_PAGE, i), writes,
                           i >= 8 ? "a walk of a range that ends below it" : "an invalidate"));
      if (i < 8 && invalidate) for (int s = 0; s < 4; s++) bk_dpi_allow_store(sector_key(line_of(page_line(MAINT_PAGE, i)), s));
    end

    // what stayed cached
    foreach (dirty[line]) expect_present(0, line, 0, 0, "in the range after the walk");
    for (int i = 0; i < 32; i += 3) expect_present(0, BASE_LINE + 100 + i, 0, 1, "below the range after the walk");
    for (int i = 0; i < 16; i++)
      expect_present(0, page_line(MAINT_PAGE, i), 1, i >= 8, i >= 8 ? "above the range after the walk" :
                     "in the range after the walk");

    // walk under traffic, with misses of the range outstanding
    host_rt = 400;
    for (int i = 0; i < 16; i++) push(i % 4, request(BK_OP_READ, BASE_LINE + 1024 + i, 64 * (i % 4), 64));
    wait_cycles(40);
    since = cycle;
    maint_traffic[0] = 1;
    maint_start(0, first, last, command);
    push(0, request(BK_OP_WRITE, BASE_LINE + 1024, 0, 64));
    config_new = traffic();
    config_new.base_line = BASE_LINE + 200;
    config_new.lines = 600;
    config_new.hot_lines = 64;
    config_new.max_outstanding = 8;
    set_traffic(1, BK_PORTS - 1, ENG_RANDOM, config_new);
    set_traffic(BK_PORTS, ENGINES - 1, ENG_RANDOM, config_new);
    config_new.base_line = page_line(MAINT_PAGE, 0);
    config_new.lines = 16;
    config_new.hot_lines = 0;
    set_traffic(3, 3, ENG_RANDOM, config_new);
    if (invalidate) allow_drops(1);
    host_third_base_line = BASE_LINE + 200;
    host_third_lines = 600;
    host_third_permille = 10;

    // command and range writes while busy
    reg_read(0, REG_MAINT_STATUS, value);
    if (value != 32'h1) tb_error($sformatf("apb 0: MAINT_STATUS 0x%08h right after a command under traffic", value));
    reg_write(0, REG_MAINT_CMD, command);
    reg_write(0, REG_MAINT_END_LO, 32'h0);
    reg_expect(0, REG_MAINT_END_LO, 32'(last << 8), '1, "MAINT_END_LO written while busy");
    maint_wait(0, 20 * wd_bound, 32'h6);
    maint_traffic[0] = 0;
    stop_traffic();
    host_third_permille = 0;
    wait_idle(wd_bound);
    if (invalidate) allow_drops(0);
    host_rt = 200;
    for (int i = 1; i < 16; i++) expect_present(0, BASE_LINE + 1024 + i, 0, 0, "missing when the walk started");

    // empty range
    for (int i = 0; i < 8; i++) push(i % 4, request(BK_OP_WRITE, int'(first) + 3 + 7 * i, 0, 256));
    wait_idle(wd_bound);
    since = cycle;
    maint_start(0, last, first, command);
    maint_wait(0, wd_bound, 32'h2);
    for (int i = 0; i < 8; i++) begin
      writebacks_for(0, int'(first) + 3 + 7 * i, since, per_sector);
      if (per_sector.sum() != 0)
        tb_error($sformatf("agent 0: line 0x%010h written back by a walk of an empty range", int'(first) + 3 + 7 * i));
      expect_present(0, int'(first) + 3 + 7 * i, 0, 1, "after a walk of an empty range");
    end

    // ports 1 to 3 stream single-sector read misses over 32 lines of the last set of the range that
    // the walker visits, more lines than the set has ways, from before the command until the walk ends.
    // port 0 reads lines of that set now and then. the walk must end, and the engine watchdog holds every
    // read to the completion bound.
    begin
      longint stream_start;
      longint stream_line;
      int streamed;
      int probes;
      bit started;
      stream_line = first + (CFG.sets - 1 - first % CFG.sets);
      stream_start = cycle;
      streamed = 0;
      probes = 0;
      started = 0;
      while ((!started || maint_irq_cycle[0] < 0) && cycle - stream_start < 20 * wd_bound) begin
        for (int port = 1; port < BK_PORTS; port++) begin
          if (dir_q[port].size() < 4) begin
            push(port, request(BK_OP_READ, int'(stream_line) + CFG.sets * (streamed % 32), 64 * (streamed % 4), 64));
            streamed++;
          end
        end
        if ((cycle - stream_start) % 50 == 0 && dir_q[0].size() < 4) begin
          push(0, request(BK_OP_READ, int'(stream_line) + CFG.sets * (probes % 32), 64 * ((probes + 2) % 4), 64));
          probes++;
        end
        if (!started && cycle - stream_start >= 400) begin
          maint_start(0, first, last, command);
          started = 1;
        end
        @(posedge clk);
      end
      $display("agent 0: %0d reads streamed into one set of the range, %0d reads from port 0, %0d cycles after the command",
               streamed, probes, cycle - stream_start - 400);
      maint_wait(0, 0, 32'h2);
      wait_idle(wd_bound);
    end

    // a flush of one dirty device-bias line in the last set that pipe 1 visits, with slow write
    // responses. the line's victim entry hands its write-back to a tracker entry after the walk has
    // passed every set, and the interrupt must wait for the B response.
    if (!invalidate) begin
      int b_latency;
      int line;
      line = page_line(7, 15);
      flip_page(0, 7, 1, 4 * wd_bound);
      push(0, request(BK_OP_WRITE, line, 0, 256));
      wait_idle(wd_bound);
      b_latency = mem_b_latency;
      mem_b_latency = 600;
      since = cycle;
      maint_start(0, line, line, command);
      maint_wait(0, 20 * wd_bound, 32'h2);
      mem_b_latency = b_latency;
      if (writes_for(0, line, since) != 1)
        tb_error($sformatf("agent 0: device line 0x%010h in the last set written %0d times by a flush", line,
                           writes_for(0, line, since)));
      wait_idle(wd_bound);
      flip_page(0, 7, 0, 4 * wd_bound);
    end

    flip_page(0, MAINT_PAGE, 0, 4 * wd_bound);
    reg_write(0, REG_WINDOW_LO, 32'h0);
  endtask

  // counters against the traffic seen at the ports

  // where the Counters table leaves room, the bounds cover every reading of it
  function automatic void counter_bounds(input int inst, input int index, output longint low, output longint high);
    case (index)
      0: begin
        high = seen_eng_sectors[inst];
        low = high - seen_grant_sectors[inst] - seen_r_ok_high[inst] - 4 * seen_eng_err_beats[inst];
        if (low < 0) low = 0;
      end
      1: begin
        low  = seen_read_sectors[inst] + seen_ar_low[inst];
        high = seen_read_sectors[inst] + seen_ar_high[inst];
      end
      2: begin
        low  = seen_grant_sectors[inst] - dropped_grant_sectors[inst];
        high = low;
      end
      3: begin
        low  = seen_r_ok_low[inst];
        high = seen_r_ok_high[inst];
      end
      4: begin
        low  = seen_wb_sectors[inst];
        high = low;
      end
      5: begin
        low  = seen_w_dirty[inst];
        high = low;
      end
      6: begin
        low  = seen_upgrade_sectors[inst];
        high = low;
      end
      7: begin
        low  = seen_snoops[inst];
        high = low;
      end
      8: begin
        low  = seen_snoop_data[inst];
        high = low;
      end
      9: begin
        low  = seen_wbpend[inst] + tracked_reads[inst];
        high = low + seen_snoop_data[inst] + seen_read_sectors[inst] + seen_ar_high[inst];
      end
      10: begin
        low  = seen_flip_messages[inst] / 16;
        high = low;
      end
      default: begin
        low  = seen_grant_errors[inst] + seen_r_err_bursts[inst] + seen_b_err[inst] + other_errors[inst];
        high = seen_grant_errors[inst] + seen_r_err_beats[inst] + seen_b_err[inst] + other_errors[inst];
      end
    endcase
  endfunction

  task automatic counter_exact(input int inst, input int index, input longint expected, input string name);
    longint value;
    counter_read(inst, index, value);
    $display("agent %0d counter %0d (%s): %0d, expected %0d", inst, index, name, value, expected);
    if (value != expected)
      tb_error($sformatf("agent %0d: counter %0d (%s) reads %0d, the ports show %0d", inst, index, name, value,
                         expected));
  endtask

  task automatic counter_within(input int inst, input int index, input longint low, input longint high,
                                input string name);
    longint value;
    counter_read(inst, index, value);
    $display("agent %0d counter %0d (%s): %0d, expected %0d to %0d", inst, index, name, value, low, high);
    if (value < low || value > high)
      tb_error($sformatf("agent %0d: counter %0d (%s) reads %0d, the ports allow %0d to %0d", inst, index, name,
                         value, low, high));
  endtask

  // the read-back waits for the write-back to be sent, so that it finds the sector in the tracker

  function automatic bit write_back_open(input int inst, input longint line);
    foreach (wb_open[inst][txn]) if (wb_open[inst][txn] == line) return 1;
    return 0;
  endfunction

  task automatic victim_rounds(input int inst, input int rounds);
    for (int round = 0; round < rounds; round++) begin
      int line;
      longint start;
      longint accepted;
      line = BASE_LINE + 20_000 + round;
      push(inst * BK_PORTS, request(BK_OP_WRITE, line, 0, 256));
      wait_idle(wd_bound);
      for (int k = 1; k <= CFG.ways; k++) push(inst * BK_PORTS, request(BK_OP_READ, line + k * CFG.sets, 0, 64));
      start = cycle;
      while (!write_back_open(inst, line) && cycle - start < wd_bound) @(posedge clk);
      accepted = eng_accepted[inst * BK_PORTS + 1];
      push(inst * BK_PORTS + 1, request(BK_OP_READ, line, 64 * (round % 4), 64));
      while (eng_accepted[inst * BK_PORTS + 1] == accepted && cycle - start < wd_bound) @(posedge clk);
      if (write_back_open(inst, line)) tracked_reads[inst]++;
      if (round % 2 == 1)
        third_q.push_back('{op: THIRD_SNOOP_SHARED, line: line_of(line), mask: 4'hf, broadcast: 1'b1, write: 1'b0});
      wait_idle(wd_bound);
    end
  endtask

  task automatic test_counters();
    eng_cfg_t config_new;
    longint flips[AGENTS];
    longint value;
    logic [31:0] status;
    clear_seen();
    shadow_reset();
    flips = '{0, 0};
    open_window(0);
    flip_page(0, 11, 1, 4 * wd_bound);
    flip_page(0, 12, 1, 4 * wd_bound);
    flip_page(0, 12, 1, 4 * wd_bound);
    flips[0] += 2;

    // one refused flip and one AXI error of each kind
    reg_write(1, REG_FLIP_CMD, 32'h3);
    reg_expect(1, REG_FLIP_STATUS, 32'h4, '1, "FLIP_STATUS after a flip with the window disabled");
    other_errors[1]++;
    push(1, request(BK_OP_WRITE, page_line(12, 0), 0, 256));
    wait_idle(wd_bound);
    mem_err_pct = 100;
    push(0, request(BK_OP_READ, page_line(11, 0), 64, 64));
    wait_idle(wd_bound);
    maint_start(0, page_line(12, 0), page_line(12, 0), CMD_FLUSH);
    maint_wait(0, wd_bound, 32'h2);
    wait_cycles(200);
    mem_err_pct = 0;

    // victims, then a random mix
    victim_rounds(0, 8);
    victim_rounds(1, 4);
    host_grant_err_pct = 2;
    host_third_permille = 10;
    config_new = traffic();
    set_traffic(0, ENGINES - 1, ENG_RANDOM, config_new);
    config_new.base_line = page_line(11, 0);
    config_new.lines = 32;
    config_new.hot_lines = 0;
    set_traffic(3, 3, ENG_RANDOM, config_new);
    run_random(run_cycles);
    stop_traffic();
    host_third_permille = 0;
    wait_idle(4 * wd_bound);
    host_grant_err_pct = 0;
    flip_page(0, 11, 0, 4 * wd_bound);
    flip_page(0, 12, 0, 4 * wd_bound);
    flips[0] += 2;
    reg_write(0, REG_WINDOW_LO, 32'h0);
    wait_cycles(500);

    for (int inst = 0; inst < AGENTS; inst++) begin
      $display("agent %0d ports: %0d request sectors, %0d ERR beats, %0d ERR grants for %0d sectors, %0d failed AXI read bursts",
               inst, seen_eng_sectors[inst], seen_eng_err_beats[inst], seen_grant_errors[inst],
               seen_grant_error_sectors[inst], seen_r_err_bursts[inst]);
      if (seen_grant_sectors[inst] != host_granted[inst] || seen_wb_sectors[inst] != host_wb_sectors[inst] ||
          seen_snoops[inst] != host_snoops[inst])
        tb_error($sformatf("agent %0d: port monitor and host model disagree (%0d/%0d granted, %0d/%0d written back, %0d/%0d snoops)",
                           inst, seen_grant_sectors[inst], host_granted[inst], seen_wb_sectors[inst],
                           host_wb_sectors[inst], seen_snoops[inst], host_snoops[inst]));
      for (int index = 0; index < COUNTERS; index++) begin
        longint low;
        longint high;
        counter_bounds(inst, index, low, high);
        if (low == high) counter_exact(inst, index, low, COUNTER_NAMES[index]);
        else counter_within(inst, index, low, high, COUNTER_NAMES[index]);
      end
      if (seen_flip_messages[inst] / 16 != flips[inst])
        tb_error($sformatf("agent %0d: %0d flip messages at the host port after %0d flips", inst,
                           seen_flip_messages[inst], flips[inst]));
      counter_read(inst, 11, value);
      reg_expect(inst, REG_ERR_COUNT, 32'(value), '1, "ERR_COUNT against the error counter");
      reg_read(inst, REG_ERR_STATUS, status);
      $display("agent %0d ERR_STATUS 0x%08h", inst, status);
    end
    if (seen_r_err_bursts[0] == 0 || seen_b_err[0] == 0)
      tb_error("counters: the injected AXI read and write errors were not seen at the ports");
  endtask

  // register header test, driven from C through the header's own macros

  import "DPI-C" function int bk_hdr_start(input int inst);
  import "DPI-C" function int bk_hdr_next(
    input int data,
    input int high,
    input int error,
    output int addr,
    output int value
  );
  import "DPI-C" function int bk_hdr_failures();

  localparam int ACT_END = 0;
  localparam int ACT_READ = 1;
  localparam int ACT_WRITE = 2;
  localparam int ACT_WAIT = 3;
  localparam int ACT_STIM = 4;
  localparam int ACT_COUNTER = 5;
  localparam int ACT_IRQ = 6;

  task automatic header_stimulus(input int inst, input int code, input int argument);
    int other;
    other = 1 - inst;
    case (code)
      1: push(inst * BK_PORTS, request(BK_OP_WRITE, argument, 0, 256));
      2: push(inst * BK_PORTS, request(BK_OP_READ, argument, 0, 64));
      3: grant_error(inst, argument);
      4: begin
        idle_grant(inst, argument);
        other_errors[inst]++;
      end
      5: begin
        wrong_sector(inst, argument);
        other_errors[inst]++;
      end
      6: mem_err_pct = argument;
      7: third_q.push_back('{op: THIRD_SNOOP_SHARED, line: line_of(argument), mask: 4'hf, broadcast: 1'b1,
                            write: 1'b0});
      8: begin
        push(other * BK_PORTS, request(BK_OP_READ, argument, 0, 256));
        wait_idle(wd_bound);
        push(inst * BK_PORTS, request(BK_OP_READ, argument, 0, 256));
        wait_idle(wd_bound);
        push(inst * BK_PORTS, request(BK_OP_WRITE, argument, 0, 64));
      end
      9: begin
        inject_q[inst].push_back('{kind: INJECT_WB_ACK_IDLE, txn: 8'(argument)});
        wait_cycles(300);
        other_errors[inst]++;
      end
      default: tb_error($sformatf("register header test asks for stimulus %0d", code));
    endcase
    wait_idle(wd_bound);
  endtask

  task automatic test_regs_header();
    string root;
    int kind;
    int addr;
    int value;
    int data;
    int high;
    int error;
    int actions;
    int inst;
    inst = 1;
    clear_seen();
    shadow_reset();

    // strict C11 build of the header
    if (!$value$plusargs("root=%s", root)) tb_error("regs_header: no +root to find the register header");
    else if ($system($sformatf("gcc -Wall -Wextra -Werror -std=c11 -pedantic -c -o /dev/null %s/dv/tb/bk_tb_regs_header.c",
                               root)) != 0)
      tb_error("regs_header: the register header does not compile with gcc -Wall -Werror -std=c11");

    void'(bk_hdr_start(inst));
    data = 0;
    high = 0;
    error = 0;
    actions = 0;
    forever begin
      logic [31:0] read_value;
      bit read_error;
      longint low_bound;
      longint high_bound;
      kind = bk_hdr_next(data, high, error, addr, value);
      if (kind == ACT_END) break;
      actions++;
      data = 0;
      high = 0;
      error = 0;
      case (kind)
        ACT_READ, ACT_WRITE: begin
          apb(inst, kind == ACT_WRITE, 12'(addr), value, read_value, read_error);
          data  = int'(read_value);
          error = int'(read_error);
          if (!read_error && kind == ACT_WRITE) shadow_write(inst, 12'(addr), value);
          if (!read_error && kind == ACT_READ) shadow_read(inst, 12'(addr), read_value);
        end
        ACT_WAIT: wait_cycles(longint'(value));
        ACT_STIM: header_stimulus(inst, addr, value);
        ACT_COUNTER: begin
          if (addr == 11) begin
            reg_read(inst, REG_ERR_COUNT, read_value);
            low_bound  = longint'(read_value);
            high_bound = low_bound;
          end else begin
            counter_bounds(inst, addr, low_bound, high_bound);
          end
          data = int'(low_bound);
          high = int'(high_bound);
        end
        ACT_IRQ: begin
          wait_cycles(2);
          data = int'(irq_level[inst]);
        end
        default: tb_error($sformatf("register header test asks for action %0d", kind));
      endcase
    end
    $display("register header test: %0d actions, %0d failures", actions, bk_hdr_failures());
    if (bk_hdr_failures() != 0)
      tb_error($sformatf("register header test: %0d checks failed", bk_hdr_failures()));
    if (actions < 200) tb_error($sformatf("register header test stopped after %0d actions", actions));
  endtask

  // reset and initialization

  // registers away from their reset values
  task automatic dirty_registers(input int inst);
    open_window(inst);
    reg_write(inst, REG_IRQ_ENABLE, 32'hf);
    reg_write(inst, REG_FLIP_PAGE, 32'h1234);
    set_range(inst, BASE_LINE, BASE_LINE + 2 * LINES);
    grant_error(inst, BASE_LINE + 30_000 + inst);
  endtask

  // reset with an ID read and engine requests waiting for the first cycle after initialization
  task automatic reset_and_check(input int cycles);
    longint released;
    apb_rsp_t result;
    @(negedge clk);
    rst_n = 1'b0;
    bk_dpi_resync();
    shadow_reset();
    for (int key = 0; key < ENGINES; key++) begin
      first_ready_cycle[key] = -1;
      dir_q[key].delete();
    end
    third_q.delete();
    race_q.delete();
    stop_traffic();
    host_third_permille = 0;
    host_grant_err_pct = 0;
    mem_err_pct = 0;
    repeat (cycles) @(negedge clk);
    clear_seen();
    shadow_reset();
    for (int inst = 0; inst < AGENTS; inst++) begin
      apb_result[inst].delete();
      apb_q[inst].push_back('{write: 1'b0, addr: REG_ID, data: '0});
    end
    push(0, request(BK_OP_READ, BASE_LINE + 40_000, 0, 256));
    push(BK_PORTS + 2, request(BK_OP_WRITE, BASE_LINE + 40_001, 0, 64));
    rst_n = 1'b1;
    released = cycle;
    while (init_busy) @(posedge clk);
    for (int inst = 0; inst < AGENTS; inst++) begin
      while (apb_result[inst].size() == 0) @(posedge clk);
      result = apb_result[inst].pop_front();
      if (result.error || result.data != BK_ID_VALUE)
        tb_error($sformatf("apb %0d: ID read across initialization returned 0x%08h, PSLVERR %0b", inst, result.data,
                           result.error));
      if (result.cycle - released < CFG.init_cycles || result.cycle - released > CFG.init_cycles + 4)
        tb_error($sformatf("apb %0d: first transfer after reset completed %0d cycles after the release", inst,
                           result.cycle - released));
    end
    wait_port(0, wd_bound);
    wait_port(BK_PORTS + 2, wd_bound);
    foreach (first_ready_cycle[key]) begin
      if (key != 0 && key != BK_PORTS + 2) continue;
      if (eng_first_accept[key] != first_ready_cycle[key])
        tb_error($sformatf("engine %0d: first request after reset accepted in cycle %0d, ready first high in %0d",
                           key, eng_first_accept[key], first_ready_cycle[key]));
      if (first_ready_cycle[key] - released < CFG.init_cycles || first_ready_cycle[key] - released > CFG.init_cycles + 4)
        tb_error($sformatf("engine %0d: ready first high %0d cycles after the release", key,
                           first_ready_cycle[key] - released));
    end

    // every register at its reset value, the two requests aside
    for (int inst = 0; inst < AGENTS; inst++) begin
      check_reset_values(inst, 0, "after a reset");
      for (int index = 0; index < COUNTERS; index++) begin
        longint value;
        longint low;
        longint high;
        counter_read(inst, index, value);
        counter_bounds(inst, index, low, high);
        if (index == 0) low = 0;
        if (value < low || value > high)
          tb_error($sformatf("apb %0d: counter %0d reads %0d after a reset and one request, expected %0d to %0d",
                             inst, index, value, low, high));
      end
    end
  endtask

  // page read after a reset
  task automatic expect_host_bias(input int inst, input int page);
    longint since;
    open_window(inst);
    since = cycle;
    push(inst * BK_PORTS, request(BK_OP_READ, page_line(page, 5), 0, 64));
    wait_idle(wd_bound);
    if (reads_for(inst, page_line(page, 5), since) != 0 || requests_for(inst, page_line(page, 5), since) != 1)
      tb_error($sformatf("agent %0d: page %0d not in host bias after a reset", inst, page));
    reg_write(inst, REG_WINDOW_LO, 32'h0);
    reg_write(inst, REG_WINDOW_HI, 32'h0);
  endtask

  task automatic busy_traffic(input int page);
    eng_cfg_t config_new;
    config_new = traffic();
    config_new.max_outstanding = 8;
    set_traffic(0, ENGINES - 1, ENG_RANDOM, config_new);
    config_new.base_line = page_line(page, 0);
    config_new.lines = 16;
    config_new.hot_lines = 0;
    set_traffic(3, 3, ENG_RANDOM, config_new);
    host_third_permille = 10;
  endtask

  task automatic test_reset_walk();
    logic [31:0] value;
    for (int round = 0; round < 3; round++) begin
      for (int inst = 0; inst < AGENTS; inst++) dirty_registers(inst);
      for (int i = 0; i < 64; i++) push(i % 4, request(BK_OP_WRITE, BASE_LINE + 7 * i, 0, 256));
      wait_idle(wd_bound);
      busy_traffic(20);
      wait_cycles(500);
      reg_write(0, REG_MAINT_CMD, round == 1 ? CMD_INVAL : CMD_FLUSH);
      reg_write(1, REG_MAINT_CMD, CMD_FLUSH);
      wait_cycles(longint'(20 + 150 * round + $urandom_range(50)));
      reg_read(0, REG_MAINT_STATUS, value);
      if (!value[0]) tb_error($sformatf("apb 0: maintenance not busy when the reset was due (round %0d)", round));
      reset_and_check(5 + round);
      busy_traffic(20);
      run_random(3000);
      stop_traffic();
      host_third_permille = 0;
      wait_idle(4 * wd_bound);
    end
  endtask

  task automatic test_reset_flip();
    logic [31:0] value;
    for (int round = 0; round < 3; round++) begin
      int page;
      page = 20 + round;
      for (int inst = 0; inst < AGENTS; inst++) dirty_registers(inst);
      if (round == 2) begin
        flip_page(0, page, 1, 4 * wd_bound);
        for (int i = 0; i < 16; i++) push(i % 4, request(BK_OP_WRITE, page_line(page, i), 0, 256));
        wait_idle(wd_bound);
      end
      busy_traffic(page);
      wait_cycles(300);
      reg_write(0, REG_FLIP_PAGE, 32'(page));
      reg_write(0, REG_FLIP_CMD, round == 2 ? 32'h1 : 32'h3);
      wait_cycles(longint'(10 + 120 * round + $urandom_range(40)));
      reg_read(0, REG_FLIP_STATUS, value);
      if (!value[0]) tb_error($sformatf("apb 0: flip not busy when the reset was due (round %0d)", round));
      reset_and_check(5 + round);
      expect_host_bias(0, page);
      busy_traffic(page + 8);
      run_random(3000);
      stop_traffic();
      host_third_permille = 0;
      wait_idle(4 * wd_bound);
    end
  endtask

  // APB transfers queued during reset
  typedef struct {
    bit          write;
    logic [11:0] addr;
    logic [31:0] data;
  } apb_plan_t;

  task automatic test_apb_first();
    apb_plan_t plan[$];
    apb_rsp_t result;
    longint released;
    for (int round = 0; round < 4; round++) begin
      plan.delete();
      case (round)
        0: plan = '{'{0, REG_STATUS, 0}, '{0, REG_STATUS, 0}, '{1, REG_IRQ_ENABLE, 32'h5}, '{0, REG_STATUS, 0}};
        1: plan = '{'{1, REG_FLIP_PAGE, 32'h77}, '{0, REG_STATUS, 0}, '{0, REG_FLIP_PAGE, 0}};
        2: plan = '{'{0, REG_STATUS, 0}, '{0, 12'h7f0, 0}, '{0, REG_STATUS, 0}};
        default: plan = '{'{0, REG_ID, 0}, '{0, REG_STATUS, 0}};
      endcase
      @(negedge clk);
      rst_n = 1'b0;
      bk_dpi_resync();
      shadow_reset();
      repeat (4 + round) @(negedge clk);
      for (int inst = 0; inst < AGENTS; inst++) begin
        apb_result[inst].delete();
        foreach (plan[i]) apb_q[inst].push_back('{write: plan[i].write, addr: plan[i].addr, data: plan[i].data});
      end
      if (round == 3) wait_cycles(100);
      rst_n = 1'b1;
      released = cycle;
      for (int inst = 0; inst < AGENTS; inst++) begin
        bit waited;
        waited = 0;
        foreach (plan[i]) begin
          bit during_init;
          while (apb_result[inst].size() == 0) @(posedge clk);
          result = apb_result[inst].pop_front();
          during_init = result.cycle - released < CFG.init_cycles;
          if (!result.done) begin
            tb_error($sformatf("apb %0d: transfer %0d after reset was cut off", inst, i));
            continue;
          end
          if (plan[i].addr != REG_STATUS) waited = 1;
          if (!waited && !during_init)
            tb_error($sformatf("apb %0d: STATUS read %0d queued at reset completed %0d cycles after the release", inst,
                               i, result.cycle - released));
          if (waited && (result.cycle - released < CFG.init_cycles || result.cycle - released > CFG.init_cycles + 4 + 3 * i))
            tb_error($sformatf("apb %0d: transfer %0d to 0x%03h queued at reset completed %0d cycles after the release",
                               inst, i, plan[i].addr, result.cycle - released));
          if (plan[i].addr == REG_STATUS && result.data != (during_init ? 32'h0 : 32'h1))
            tb_error($sformatf("apb %0d: STATUS read %0d cycles after the release returned 0x%08h", inst,
                               result.cycle - released, result.data));
          if (plan[i].addr == 12'h7f0 && !result.error)
            tb_error($sformatf("apb %0d: unmapped read queued at reset completed without PSLVERR", inst));
          if (plan[i].addr != 12'h7f0 && result.error)
            tb_error($sformatf("apb %0d: transfer to 0x%03h queued at reset completed with PSLVERR", inst,
                               plan[i].addr));
          if (plan[i].addr == REG_ID && result.data != BK_ID_VALUE)
            tb_error($sformatf("apb %0d: ID read queued at reset returned 0x%08h", inst, result.data));
          if (plan[i].addr == REG_FLIP_PAGE && !plan[i].write && result.data != 32'h77)
            tb_error($sformatf("apb %0d: FLIP_PAGE write queued at reset reads back 0x%08h", inst, result.data));
        end
      end
      if (round == 0) for (int inst = 0; inst < AGENTS; inst++)
        reg_expect(inst, REG_IRQ_ENABLE, 32'h5, '1, "IRQ_ENABLE written during initialization");
    end
    test_smoke();
  endtask
