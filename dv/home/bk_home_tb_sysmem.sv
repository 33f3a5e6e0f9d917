// device memory behind bk_home in the system bench, on the backing store of the host and device models
module bk_home_tb_sysmem
  import bk_pkg::*;
  import bk_tb_pkg::*;
(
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

  typedef struct {
    bk_axi_ax_t ax;
    int         sent;
    longint     due;
  } read_t;

  typedef struct {
    bk_axi_ax_t ax;
    bk_axi_w_t  beats[4];
    longint     due;
  } write_t;

  read_t      reads[$];
  bk_axi_ax_t aw_q[$];
  bk_axi_w_t  w_q[$];
  write_t     writes[$];
  int         b_q[$];
  int         r_burst;

  // counts for the test
  int reads_done;
  int writes_done;

  function automatic longint sector_addr(input bk_axi_ax_t ax, input int beat);
    return longint'({ax.addr[BK_ADDR_W-1:6], 6'd0}) + 64 * beat;
  endfunction

  function automatic int pick_read();
    int choices[$];
    foreach (reads[i]) begin
      bit older = 0;
      if (reads[i].due > cycle) continue;
      for (int j = 0; j < i; j++) if (reads[j].ax.id == reads[i].ax.id) older = 1;
      if (!older) choices.push_back(i);
    end
    if (choices.size() == 0) return -1;
    return choices[$urandom_range(choices.size() - 1)];
  endfunction

  // a write reaches the store when its B is due, so that reads issued meanwhile see the older value; the
  // value is not checked here, because bk_home writes snoop data while the new owner may already have
  // changed it, and the final sweep compares the store with the reference model
  function automatic void commit(input write_t item);
    for (int beat = 0; beat <= int'(item.ax.len); beat++) begin
      longint addr = sector_addr(item.ax, beat);
      if (item.beats[beat].strb == '0) continue;
      if (item.beats[beat].strb != '1)
        tb_error($sformatf("home memory: write of sector 0x%012h with strobe %h", addr, item.beats[beat].strb));
      bk_dpi_store_write(addr, item.beats[beat].data, longint'(item.beats[beat].strb));
    end
    writes_done++;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads.delete();
      aw_q.delete();
      w_q.delete();
      writes.delete();
      b_q.delete();
      r_burst = -1;
      ar_ready <= 1'b0;
      aw_ready <= 1'b0;
      w_ready <= 1'b0;
      r_valid <= 1'b0;
      r <= '0;
      b_valid <= 1'b0;
      b <= '0;
    end else begin
      if (ar_valid && ar_ready) begin
        read_t item;
        if (ar.size != 3'd6 || ar.burst != 2'b01 || int'(ar.addr[7:6]) + int'(ar.len) > 3)
          tb_error($sformatf("home memory: AR addr 0x%012h len %0d leaves the line", ar.addr, ar.len));
        item.ax = ar;
        item.sent = 0;
        item.due = cycle + $urandom_range(100, 20);
        reads.push_back(item);
      end
      if (aw_valid && aw_ready) aw_q.push_back(aw);
      if (w_valid && w_ready) w_q.push_back(w);
      if (r_valid && r_ready) begin
        reads[r_burst].sent++;
        if (r.last) begin
          reads.delete(r_burst);
          r_burst = -1;
          reads_done++;
        end
      end
      if (b_valid && b_ready) void'(b_q.pop_front());

      while (aw_q.size() != 0 && w_q.size() > int'(aw_q[0].len)) begin
        automatic write_t item;
        item.ax = aw_q.pop_front();
        for (int beat = 0; beat <= int'(item.ax.len); beat++) begin
          item.beats[beat] = w_q.pop_front();
          if (item.beats[beat].last != (beat == int'(item.ax.len)))
            tb_error($sformatf("home memory: W beat %0d of id %0d has last %0d", beat, item.ax.id,
                               item.beats[beat].last));
        end
        item.due = cycle + $urandom_range(120, 20);
        writes.push_back(item);
      end
      for (int i = 0; i < writes.size(); i++)
        if (writes[i].due <= cycle) begin
          commit(writes[i]);
          b_q.push_back(int'(writes[i].ax.id));
          writes.delete(i);
          i--;
        end

      if (r_burst < 0) r_burst = pick_read();
      if (!(r_valid && !r_ready)) begin
        if (r_burst >= 0) begin
          automatic bk_axi_r_t beat;
          automatic logic [511:0] value;
          bk_dpi_store_read(sector_addr(reads[r_burst].ax, reads[r_burst].sent), value);
          beat.id = reads[r_burst].ax.id;
          beat.data = value;
          beat.resp = 2'b00;
          beat.last = reads[r_burst].sent == int'(reads[r_burst].ax.len);
          r_valid <= 1'b1;
          r <= beat;
        end else begin
          r_valid <= 1'b0;
          r <= '0;
        end
      end
      if (!(b_valid && !b_ready)) begin
        if (b_q.size() != 0) begin
          b_valid <= 1'b1;
          b.id <= BK_AXI_ID_W'(b_q[0]);
          b.resp <= 2'b00;
        end else begin
          b_valid <= 1'b0;
          b <= '0;
        end
      end
      ar_ready <= $urandom_range(9) != 0;
      aw_ready <= $urandom_range(9) != 0;
      w_ready <= $urandom_range(9) != 0;
    end
  end

endmodule
