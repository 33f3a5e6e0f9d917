// bench records carry whole messages and requests, of which each check reads only some fields
/* verilator lint_off UNUSEDSIGNAL */
module bk_tb_mem
  import bk_pkg::*;
  import bk_tb_pkg::*;
#(
    parameter int INST = 0
) (
    input  logic       clk,
    input  logic       rst_n,
    input  logic       ar_valid,
    input  bk_axi_ax_t ar,
    output logic       ar_ready,
    output logic       r_valid,
    output bk_axi_r_t  r,
    input  logic       r_ready,
    input  logic       aw_valid,
    input  bk_axi_ax_t aw,
    output logic       aw_ready,
    input  logic       w_valid,
    input  bk_axi_w_t  w,
    output logic       w_ready,
    output logic       b_valid,
    output bk_axi_b_t  b,
    input  logic       b_ready
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam int IDS = 1 << BK_AXI_ID_W;

  typedef struct {
    bk_axi_ax_t ax;
    longint     due;
    int         beat;
    logic [1:0] resp;
    logic [3:0] dirty;
  } burst_t;

  burst_t reads[$];
  burst_t writes[$];
  burst_t responses[$];
  bk_axi_w_t w_early[$];
  int read_current;
  bit stray_current;
  mem_trace_t b_record;
  longint reads_done;
  longint writes_done;
  // set by a test to hold the read address channel
  bit ar_hold = 1'b0;

  function automatic logic [3:0] sectors_of(input bk_axi_ax_t ax);
    logic [3:0] mask;
    mask = '0;
    for (int s = 0; s < 4; s++) if (s >= int'(ax.addr[7:6]) && s <= int'(ax.addr[7:6]) + int'(ax.len)) mask[s] = 1;
    return mask;
  endfunction

  // the first and last sector of a burst are always requested or dirty; the ones between may be skipped
  function automatic logic [3:0] ends_of(input bk_axi_ax_t ax);
    logic [3:0] mask;
    mask = '0;
    mask[ax.addr[7:6]] = 1'b1;
    mask[2'(int'(ax.addr[7:6]) + int'(ax.len))] = 1'b1;
    return mask;
  endfunction

  function automatic bit burst_ok(input bk_axi_ax_t ax, input string channel);
    if (ax.size != BK_AXI_SIZE_64B || ax.burst != BK_AXI_BURST_INCR || ax.addr[5:0] != 0 ||
        int'(ax.addr[7:6]) + int'(ax.len) > 3) begin
      tb_error($sformatf(
               "memory %0d: %s burst id %0d addr 0x%012h len %0d size %0d burst %0d",
               INST,
               channel,
               ax.id,
               ax.addr,
               ax.len,
               ax.size,
               ax.burst
               ));
      return 0;
    end
    return 1;
  endfunction

  // the block reads and writes only lines of pages that the tests gave device bias
  function automatic void check_bias(input bk_axi_ax_t ax, input string channel);
    logic [BK_LINE_W-1:0] line;
    int page;
    line = ax.addr[BK_ADDR_W-1:8];
    page = int'(line[19:4]);
    if (!window_on[INST] || line[BK_LINE_W-1:20] != window_base)
      tb_error($sformatf("memory %0d: %s of line 0x%010h outside the device window", INST, channel, line));
    else if (!page_bias[INST].exists(page) || page_bias[INST][page] == PAGE_HOST)
      tb_error($sformatf("memory %0d: %s of line 0x%010h in host-bias page 0x%04h", INST, channel, line, page));
  endfunction

  // a sector is being written once an end of its burst names it or a beat with strobes has carried it
  function automatic bit write_open(input logic [BK_LINE_W-1:0] line, input logic [3:0] mask);
    foreach (writes[i]) if (writes[i].ax.addr[BK_ADDR_W-1:8] == line && (writes[i].dirty & mask) != 0) return 1;
    foreach (responses[i])
    if (responses[i].ax.addr[BK_ADDR_W-1:8] == line && (responses[i].dirty & mask) != 0) return 1;
    return 0;
  endfunction

  function automatic void accept_read(input bk_axi_ax_t ax);
    logic [BK_LINE_W-1:0] line;
    logic [1:0] resp;
    line = ax.addr[BK_ADDR_W-1:8];
    void'(burst_ok(ax, "read"));
    check_bias(ax, "read");
    foreach (reads[i])
    if (reads[i].ax.addr[BK_ADDR_W-1:8] == line &&
        (ends_of(reads[i].ax) & ~((4'b1 << (int'(reads[i].ax.addr[7:6]) + reads[i].beat)) - 4'b1) & ends_of(ax)) != 0)
      tb_error($sformatf(
               "memory %0d: read id %0d of line 0x%010h sectors %b while read id %0d of sectors %b is open at beat %0d",
               INST, ax.id, line, sectors_of(ax), reads[i].ax.id, sectors_of(reads[i].ax), reads[i].beat));
    if (write_open(line, ends_of(ax)))
      tb_error($sformatf("memory %0d: read of line 0x%010h sectors %b while a write of them is open", INST, line,
                         sectors_of(ax)));
    // random errors only on one-beat bursts, so that every injected error is on a requested sector
    resp = (ax.len == 0 && rand_pct(mem_err_pct)) ? mem_err_resp : RESP_OKAY;
    if (tb_trace)
      $display("[%0d] memory %0d <- AR id %0d line %h sectors %b", cycle, INST, ax.id, line, sectors_of(ax));
    reads.push_back('{ax: ax, due: cycle + longint'(mem_latency), beat: 0, resp: resp, dirty: '0});
    mem_ar_trace[INST].push_back('{cycle: cycle, write: 0, id: ax.id, line: line, mask: sectors_of(ax),
                                 resp: resp});
  endfunction

  function automatic void accept_write(input bk_axi_ax_t ax);
    logic [BK_LINE_W-1:0] line;
    logic [1:0] resp;
    line = ax.addr[BK_ADDR_W-1:8];
    void'(burst_ok(ax, "write"));
    check_bias(ax, "write");
    foreach (writes[i])
    if (writes[i].ax.id == ax.id)
      tb_error($sformatf("memory %0d: write id %0d reused before its response", INST, ax.id));
    foreach (responses[i])
    if (responses[i].ax.id == ax.id)
      tb_error($sformatf("memory %0d: write id %0d reused before its response", INST, ax.id));
    resp = rand_pct(mem_err_pct) ? mem_err_resp : RESP_OKAY;
    for (int i = 0; i < mem_fail_write[INST].size(); i++) begin
      if (mem_fail_write[INST][i] == longint'(line)) begin
        resp = mem_err_resp;
        mem_fail_write[INST].delete(i);
        break;
      end
    end
    if (resp != RESP_OKAY) mem_errors_injected[INST]++;
    if (tb_trace)
      $display("[%0d] memory %0d <- AW id %0d line %h sectors %b", cycle, INST, ax.id, line, sectors_of(ax));
    writes.push_back('{ax: ax, due: 0, beat: 0, resp: resp, dirty: ends_of(ax)});
    mem_aw_trace[INST].push_back('{cycle: cycle, write: 1, id: ax.id, line: line, mask: sectors_of(ax),
                                 resp: resp});
  endfunction

  // w beats go to the oldest address that still needs data, and wait for it when they come first
  function automatic bit apply_beat(input bk_axi_w_t beat);
    int index;
    longint sector_addr;
    logic [511:0] value;
    bit edge_beat;
    index = -1;
    for (int i = 0; i < writes.size() && index < 0; i++) if (writes[i].beat <= int'(writes[i].ax.len)) index = i;
    if (index < 0) return 0;
    sector_addr = longint'({writes[index].ax.addr[BK_ADDR_W-1:6], 6'd0}) + 64 * writes[index].beat;
    edge_beat = writes[index].beat == 0 || writes[index].beat == int'(writes[index].ax.len);
    if (beat.strb != '1 && (beat.strb != '0 || edge_beat))
      tb_error($sformatf("memory %0d: write beat of sector 0x%012h has strobe %h", INST, sector_addr, beat.strb));
    if (beat.strb == '1) mem_w_dirty[INST]++;
    if (beat.strb != '0) writes[index].dirty[2'(int'(writes[index].ax.addr[7:6]) + writes[index].beat)] = 1'b1;
    if (beat.strb != '0) begin
      bk_dpi_store_write(sector_addr, beat.data, longint'(beat.strb));
      bk_dpi_store_read(sector_addr, value);
      if (bk_dpi_observe(sector_addr, value) == REF_MISMATCH) begin
        tb_error(
            $sformatf("memory %0d: write of sector 0x%012h holds a value no legal order gives", INST, sector_addr));
        bk_dpi_explain(sector_addr, value);
      end
    end
    if (beat.last != (writes[index].beat == int'(writes[index].ax.len)))
      tb_error($sformatf(
               "memory %0d: write beat %0d of id %0d has last %0d", INST, writes[index].beat, writes[index].ax.id,
               beat.last));
    writes[index].beat++;
    if (writes[index].beat > int'(writes[index].ax.len)) begin
      writes[index].due = cycle + longint'(mem_b_latency);
      responses.push_back(writes[index]);
      writes.delete(index);
      writes_done++;
    end
    return 1;
  endfunction

  // the oldest ready burst of an id goes first; across ids the choice is random
  function automatic int pick(ref burst_t list[$]);
    int candidates[$];
    for (int i = 0; i < list.size(); i++) begin
      bit older_same_id;
      older_same_id = 0;
      for (int j = 0; j < i; j++) if (list[j].ax.id == list[i].ax.id) older_same_id = 1;
      if (!older_same_id && list[i].due <= cycle) candidates.push_back(i);
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(candidates.size()-1)];
  endfunction

  function automatic int idle_id(input bit for_write);
    bit used[IDS];
    if (for_write) begin
      foreach (writes[i]) used[writes[i].ax.id] = 1;
      foreach (responses[i]) used[responses[i].ax.id] = 1;
    end else begin
      foreach (reads[i]) used[reads[i].ax.id] = 1;
    end
    for (int k = 0; k < IDS; k++) begin
      int id;
      id = (k + $urandom_range(IDS - 1)) % IDS;
      if (!used[id]) return id;
    end
    return -1;
  endfunction

  function automatic bk_axi_r_t read_beat(input int index);
    bk_axi_r_t beat;
    longint sector_addr;
    logic [511:0] value;
    sector_addr = longint'({reads[index].ax.addr[BK_ADDR_W-1:6], 6'd0}) + 64 * reads[index].beat;
    bk_dpi_store_read(sector_addr, value);
    beat.id   = reads[index].ax.id;
    beat.data = value;
    beat.resp = reads[index].resp;
    for (int i = 0; i < mem_fail_read[INST].size(); i++) begin
      if (mem_fail_read[INST][i] == sector_addr) begin
        beat.resp = mem_err_resp;
        break;
      end
    end
    beat.last = reads[index].beat == int'(reads[index].ax.len);
    return beat;
  endfunction

  /* verilator lint_off BLKSEQ */
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads.delete();
      writes.delete();
      responses.delete();
      w_early.delete();
      read_current = -1;
      stray_current = 0;
      ar_ready <= 1'b0;
      aw_ready <= 1'b0;
      w_ready <= 1'b0;
      r_valid <= 1'b0;
      b_valid <= 1'b0;
      r <= '0;
      b <= '0;
    end else begin
      mem_reads_open_sum[INST] += longint'(reads.size());
      if (r_valid && !r_ready) mem_r_stall[INST]++;
      if (!r_valid) mem_r_idle[INST]++;
      if (ar_valid && ar_ready) accept_read(ar);
      if (aw_valid && aw_ready) accept_write(aw);
      if (w_valid && w_ready) w_early.push_back(w);
      while (w_early.size() > 0 && apply_beat(w_early[0])) void'(w_early.pop_front());

      if (r_valid && r_ready) begin
        if (tb_trace) $display("[%0d] memory %0d -> R id %0d resp %0d last %0d", cycle, INST, r.id, r.resp, r.last);
        if (r.resp == RESP_OKAY) mem_r_okay[INST]++;
        else mem_r_error[INST]++;
        if (stray_current) begin
          stray_current = 0;
        end else begin
          if (r.resp != RESP_OKAY) begin
            mem_errors_injected[INST]++;
            for (int i = 0; i < mem_fail_read[INST].size(); i++) begin
              if (mem_fail_read[INST][i] == longint'({reads[read_current].ax.addr[BK_ADDR_W-1:6], 6'd0}) +
                  64 * reads[read_current].beat) begin
                mem_fail_read[INST].delete(i);
                break;
              end
            end
          end
          reads[read_current].beat++;
          if (reads[read_current].beat > int'(reads[read_current].ax.len)) begin
            reads.delete(read_current);
            read_current = -1;
            reads_done++;
          end
        end
      end

      // a beat for an idle id goes only between bursts
      if (r_valid && !r_ready) begin
        r_valid <= 1'b1;
      end else begin
        if (read_current < 0 && !stray_current && mem_stray_r[INST] > 0) begin
          int id;
          bk_axi_r_t beat;
          id = idle_id(0);
          if (id >= 0) begin
            beat.id = BK_AXI_ID_W'(id);
            beat.data = {16{$urandom}};
            beat.resp = RESP_OKAY;
            beat.last = 1'b1;
            stray_current = 1;
            mem_stray_r[INST]--;
            r <= beat;
            r_valid <= 1'b1;
          end
        end
        if (!stray_current) begin
          if (read_current < 0) read_current = pick(reads);
          if (read_current >= 0) begin
            r <= read_beat(read_current);
            r_valid <= 1'b1;
          end else begin
            r_valid <= 1'b0;
          end
        end
      end

      if (b_valid && b_ready) begin
        if (tb_trace) $display("[%0d] memory %0d -> B id %0d resp %0d", cycle, INST, b.id, b.resp);
        b_record.cycle = cycle;
        mem_b_trace[INST].push_back(b_record);
      end
      mem_b_due[INST] = 0;
      foreach (responses[i]) if (responses[i].due <= cycle) mem_b_due[INST]++;
      if (!b_valid || b_ready) begin
        int index;
        index = (cycle >= mem_b_release[INST]) ? pick(responses) : -1;
        if (mem_stray_b[INST] > 0 && idle_id(1) >= 0) begin
          bk_axi_b_t response;
          response.id = BK_AXI_ID_W'(idle_id(1));
          response.resp = RESP_OKAY;
          b_record = '{cycle: 0, write: 1, id: response.id, line: '0, mask: '0, resp: RESP_OKAY};
          mem_stray_b[INST]--;
          b <= response;
          b_valid <= 1'b1;
        end else if (index >= 0) begin
          bk_axi_b_t response;
          response.id   = responses[index].ax.id;
          response.resp = responses[index].resp;
          b_record = '{cycle: 0, write: 1, id: response.id, line: responses[index].ax.addr[BK_ADDR_W-1:8],
                       mask: sectors_of(responses[index].ax), resp: response.resp};
          responses.delete(index);
          b <= response;
          b_valid <= 1'b1;
        end else begin
          b_valid <= 1'b0;
        end
      end
      ar_ready <= !ar_hold;
      aw_ready <= 1'b1;
      w_ready  <= 1'b1;
    end
  end
  /* verilator lint_on BLKSEQ */

endmodule
