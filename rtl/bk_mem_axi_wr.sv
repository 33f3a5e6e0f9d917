module bk_mem_axi_wr
  import bk_pkg::*;
#(
    parameter bk_cfg_t CFG = BK_CFG_DEFAULT
) (
    input logic clk,
    input logic rst_n,
    input logic enable,
    input logic err_room,

    input  logic       mwb_valid,
    input  bk_mem_wb_t mwb,
    output logic       mwb_ready,

    output logic       axi_aw_valid,
    output bk_axi_ax_t axi_aw,
    input  logic       axi_aw_ready,
    output logic       axi_w_valid,
    output bk_axi_w_t  axi_w,
    input  logic       axi_w_ready,
    input  logic       axi_b_valid,
    input  bk_axi_b_t  axi_b,
    output logic       axi_b_ready,

    output logic        mwb_done_valid,
    output bk_wb_done_t mwb_done,
    output logic        err_valid,
    output bk_err_t     err
);

  localparam int unsigned IDS = CFG.trackers;
  localparam int unsigned ID_W = bk_clog2(IDS);

  logic [IDS-1:0]  open_ids;
  logic [ID_W-1:0] b_id;
  logic            b_known;

  logic                  busy;
  logic [1:0]            current;
  logic [1:0]            final_sector;
  logic [BK_SECTORS-1:0] mask;
  logic [1:0]            mask_first;
  logic [1:0]            mask_last;
  logic                  start;
  logic                  aw_free;
  logic                  w_free;
  logic                  w_next;
  logic                  w_load;
  logic                  w_hole;

  always_comb begin
    mask_first = 2'd0;
    mask_last = 2'd0;
    for (int sector = BK_SECTORS - 1; sector >= 0; sector--) begin
      if (mwb.mask[sector]) mask_first = 2'(sector);
    end
    for (int sector = 0; sector < BK_SECTORS; sector++) begin
      if (mwb.mask[sector]) mask_last = 2'(sector);
    end
  end

  // a message loads its address and first beat together, so messages follow back to back
  assign aw_free = !axi_aw_valid || axi_aw_ready;
  assign w_free = !axi_w_valid || axi_w_ready;
  assign start = enable && !busy && mwb_valid && aw_free && w_free;
  assign w_hole = busy && !mask[current];
  assign w_next = busy && w_free && (w_hole || mwb_valid);
  assign w_load = start || w_next;
  // ready leaves out the valid of the same message, so the two do not form a path through the unit
  assign mwb_ready = enable && (busy ? (w_free && !w_hole) : (aw_free && w_free));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy <= 1'b0;
      current <= '0;
      final_sector <= '0;
      mask <= '0;
      axi_aw_valid <= 1'b0;
      axi_w_valid <= 1'b0;
    end else begin
      if (start) begin
        busy <= (mask_first != mask_last);
        current <= mask_first + 2'd1;
        final_sector <= mask_last;
        mask <= mwb.mask;
      end else if (w_next) begin
        current <= current + 2'd1;
        if (current == final_sector) busy <= 1'b0;
      end

      if (start) axi_aw_valid <= 1'b1;
      else if (axi_aw_ready) axi_aw_valid <= 1'b0;

      if (w_load) axi_w_valid <= 1'b1;
      else if (axi_w_ready) axi_w_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      axi_aw.id <= BK_AXI_ID_W'(mwb.txn);
      axi_aw.addr <= {mwb.line, mask_first, 6'd0};
      axi_aw.len <= 8'(mask_last - mask_first);
      axi_aw.size <= BK_AXI_SIZE_64B;
      axi_aw.burst <= BK_AXI_BURST_INCR;
    end
    if (w_load) begin
      axi_w.data <= w_hole ? '0 : mwb.data;
      axi_w.strb <= w_hole ? '0 : '1;
      axi_w.last <= start ? (mask_first == mask_last) : (current == final_sector);
    end
  end

  // write responses, an id with no write open is dropped
  assign axi_b_ready = enable && err_room;
  assign b_id = ID_W'(axi_b.id);
  assign b_known = (32'(axi_b.id) < IDS) && open_ids[b_id];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mwb_done_valid <= 1'b0;
      err_valid <= 1'b0;
      open_ids <= '0;
    end else begin
      mwb_done_valid <= axi_b_valid && axi_b_ready && b_known;
      err_valid <= axi_b_valid && axi_b_ready && !b_known;
      for (int id = 0; id < IDS; id++) begin
        if (axi_b_valid && axi_b_ready && b_known && b_id == ID_W'(id)) open_ids[id] <= 1'b0;
        if (start && ID_W'(mwb.txn) == ID_W'(id)) open_ids[id] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (axi_b_valid) begin
      mwb_done.txn <= BK_TRACKER_W'(axi_b.id);
      mwb_done.status <= axi_b.resp[1] ? BK_STATUS_ERR : BK_STATUS_OK;
    end
  end

  assign err.code = BK_ERR_AXI_ID;
  assign err.addr = '0;

`ifndef SYNTHESIS
  aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n) axi_aw_valid && !axi_aw_ready |=> axi_aw_valid && $stable(
      axi_aw
  ));
  w_stable :
  assert property (@(posedge clk) disable iff (!rst_n) axi_w_valid && !axi_w_ready |=> axi_w_valid && $stable(
      axi_w
  ));
  beat_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) mwb_valid && mwb_ready |-> mwb.sector == (start ?
                   mask_first : current));
  last_beat_closes :
  assert property (@(posedge clk) disable iff (!rst_n) mwb_valid && mwb_ready |-> mwb.last == (start ?
                   mask_first == mask_last : current == final_sector));
  hole_inside_message :
  assert property (@(posedge clk) disable iff (!rst_n) w_hole |-> current != final_sector);
`endif

endmodule
