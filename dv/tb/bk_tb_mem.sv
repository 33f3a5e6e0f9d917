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
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  typedef struct {
    bk_axi_ax_t ax;
    longint     due;
    int         beat;
    logic [1:0] resp;
  } burst_t;

  burst_t reads[$];
  burst_t writes[$];
  burst_t responses[$];
  int read_current;
  longint reads_done;
  longint writes_done;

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

  /* verilator lint_off BLKSEQ */
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads.delete();
      writes.delete();
      responses.delete();
      read_current = -1;
      ar_ready <= 1'b0;
      aw_ready <= 1'b0;
      w_ready <= 1'b0;
      r_valid <= 1'b0;
      b_valid <= 1'b0;
      r <= '0;
      b <= '0;
    end else begin
      if (ar_valid && ar_ready) begin
        void'(burst_ok(ar, "read"));
        reads.push_back('{ax: ar, due: cycle + longint'(mem_latency), beat: 0,
                        resp: rand_pct(mem_err_pct) ? RESP_SLVERR : RESP_OKAY});
      end
      if (aw_valid && aw_ready) begin
        void'(burst_ok(aw, "write"));
        writes.push_back('{ax: aw, due: 0, beat: 0, resp: rand_pct(mem_err_pct) ? RESP_SLVERR : RESP_OKAY
                         });
      end
      if (w_valid && w_ready) begin
        int index;
        index = -1;
        for (int i = 0; i < writes.size() && index < 0; i++)
        if (writes[i].beat <= int'(writes[i].ax.len)) index = i;
        if (index < 0) begin
          tb_error($sformatf("memory %0d: write data with no address", INST));
        end else begin
          longint sector_addr;
          logic [511:0] value;
          sector_addr = longint'({writes[index].ax.addr[BK_ADDR_W-1:6], 6'd0}) + 64 * writes[index].beat;
          bk_dpi_store_write(sector_addr, w.data, longint'(w.strb));
          bk_dpi_store_read(sector_addr, value);
          if (bk_dpi_observe(sector_addr, value) == REF_MISMATCH) begin
            tb_error(
                $sformatf(
                "memory %0d: write of sector 0x%012h holds a value no legal order gives", INST, sector_addr));
            bk_dpi_explain(sector_addr, value);
          end
          if (w.last != (writes[index].beat == int'(writes[index].ax.len)))
            tb_error($sformatf(
                     "memory %0d: write beat %0d of id %0d has last %0d",
                     INST,
                     writes[index].beat,
                     writes[index].ax.id,
                     w.last
                     ));
          writes[index].beat++;
          if (writes[index].beat > int'(writes[index].ax.len)) begin
            writes[index].due = cycle + longint'(mem_latency);
            responses.push_back(writes[index]);
            writes.delete(index);
            writes_done++;
          end
        end
      end
      if (r_valid && r_ready) begin
        reads[read_current].beat++;
        if (reads[read_current].beat > int'(reads[read_current].ax.len)) begin
          reads.delete(read_current);
          read_current = -1;
          reads_done++;
        end
      end
      if (read_current < 0) read_current = pick(reads);
      if (read_current >= 0) begin
        bk_axi_r_t beat;
        logic [511:0] value;
        bk_dpi_store_read(
            longint'({reads[read_current].ax.addr[BK_ADDR_W-1:6], 6'd0}) + 64 * reads[read_current].beat,
            value);
        beat.id   = reads[read_current].ax.id;
        beat.data = value;
        beat.resp = reads[read_current].resp;
        beat.last = reads[read_current].beat == int'(reads[read_current].ax.len);
        r <= beat;
        r_valid <= 1'b1;
      end else begin
        r_valid <= 1'b0;
      end

      if (!b_valid || b_ready) begin
        int index;
        index = pick(responses);
        if (index >= 0) begin
          bk_axi_b_t response;
          response.id   = responses[index].ax.id;
          response.resp = responses[index].resp;
          responses.delete(index);
          b <= response;
          b_valid <= 1'b1;
        end else begin
          b_valid <= 1'b0;
        end
      end
      ar_ready <= 1'b1;
      aw_ready <= 1'b1;
      w_ready  <= 1'b1;
    end
  end
  /* verilator lint_on BLKSEQ */

endmodule
