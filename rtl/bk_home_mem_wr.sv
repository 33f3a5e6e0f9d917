module bk_home_mem_wr
  import bk_home_pkg::*;
#(
    parameter bk_home_cfg_t CFG = BKH_CFG_DEFAULT,
    parameter type axi_ax_t = bk_home_axi_ax_t,
    parameter type axi_w_t = bk_home_axi_w_t,
    parameter type axi_b_t = bk_home_axi_b_t
) (
    input logic clk,
    input logic rst_n,
    input logic enable,

    input  logic        wr_valid,
    input  bkh_mem_wr_t wr,
    output logic        wr_ready,

    output logic    axi_aw_valid,
    output axi_ax_t axi_aw,
    input  logic    axi_aw_ready,
    output logic    axi_w_valid,
    output axi_w_t  axi_w,
    input  logic    axi_w_ready,
    input  logic    axi_b_valid,
    input  axi_b_t  axi_b,
    output logic    axi_b_ready,

    // sector reads for the W beats
    output logic                       db_read_valid,
    input  logic                       db_read_ready,
    output logic [     BKH_SLOT_W-1:0] db_read_slot,
    input  logic [BKH_SECTOR_BITS-1:0] db_read_data,

    output logic           wdone_valid,
    output bkh_mem_wdone_t wdone,

    output logic     err_valid,
    output bkh_err_t err,
    output logic     aw_sent
);

  localparam int unsigned IDS = CFG.axi_writes;
  localparam int unsigned ID_W = (IDS > 1) ? $clog2(IDS) : 1;
  localparam int unsigned BURSTS = 4;
  localparam int unsigned W_DEPTH = 4;
  localparam int unsigned W_LEVEL_W = $clog2(W_DEPTH + 1);

  typedef struct packed {
    logic [BKH_SECTORS-1:0]                 mask;
    logic [1:0]                             first;
    logic [1:0]                             last;
    logic [BKH_SECTORS-1:0][BKH_SLOT_W-1:0] slot;
  } burst_t;

  logic                      id_valid;
  logic    [       ID_W-1:0] id_next;
  logic                      id_take;
  logic                      id_give;

  logic    [            1:0] first_sector;
  logic    [            1:0] last_sector;
  axi_ax_t                   aw_next;
  logic                      aw_room;
  burst_t                    burst_next;
  logic                      burst_room;

  logic    [BKH_ENTRY_W-1:0] id_entry      [IDS];
  logic    [ BKH_LINE_W-1:0] id_line       [IDS];
  logic    [BKH_SECTORS-1:0] id_mask       [IDS];
  logic    [        IDS-1:0] in_flight;

  logic                      burst_valid;
  burst_t                    burst;
  logic                      burst_pop;
  logic    [            1:0] offset;
  logic    [            1:0] sector;
  logic                      sector_dirty;
  logic                      beat_issue;
  logic    [  W_LEVEL_W-1:0] w_level;
  logic                      w_room;

  logic                      pending_valid;
  logic                      pending_gap;
  logic                      pending_last;
  axi_w_t                    w_next;

  logic                      b_take;
  logic    [       ID_W-1:0] b_id;
  logic                      b_known;
  logic                      done_valid;
  logic    [       ID_W-1:0] done_id;
  logic                      done_known;
  logic                      done_error;

  bk_home_mem_ids #(
      .IDS(IDS)
  ) u_ids (
      .clk       (clk),
      .rst_n     (rst_n),
      .take_valid(id_valid),
      .take      (id_take),
      .take_id   (id_next),
      .give      (id_give),
      .give_id   (done_id)
  );

  // one burst from the lowest to the highest written sector
  always_comb begin
    first_sector = 2'd0;
    last_sector  = 2'd0;
    for (int index = BKH_SECTORS - 1; index >= 0; index--) begin
      if (wr.mask[index]) first_sector = 2'(index);
    end
    for (int index = 0; index < BKH_SECTORS; index++) begin
      if (wr.mask[index]) last_sector = 2'(index);
    end
  end

  always_comb begin
    aw_next = '0;
    aw_next.id = BKH_AXI_ID_W'(id_next);
    aw_next.addr = {wr.line, first_sector, 6'd0};
    aw_next.len = 8'(last_sector - first_sector);
    aw_next.size = BKH_AXI_SIZE_64B;
    aw_next.burst = BKH_AXI_BURST_INCR;
    burst_next.mask = wr.mask;
    burst_next.first = first_sector;
    burst_next.last = last_sector;
    burst_next.slot = wr.slot;
  end

  assign id_take  = enable && wr_valid && id_valid && aw_room && burst_room;
  assign wr_ready = id_take;

  bk_fifo #(
      .T    (axi_ax_t),
      .DEPTH(2)
  ) u_aw_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (id_take),
      .in_ready (aw_room),
      .in_data  (aw_next),
      .out_valid(axi_aw_valid),
      .out_ready(axi_aw_ready),
      .out_data (axi_aw),
      /* verilator lint_off PINCONNECTEMPTY */
      .level    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign aw_sent = axi_aw_valid && axi_aw_ready;

  // W beats follow the AW order and may run ahead of their AW
  bk_fifo #(
      .T    (burst_t),
      .DEPTH(BURSTS)
  ) u_burst_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (id_take),
      .in_ready (burst_room),
      .in_data  (burst_next),
      .out_valid(burst_valid),
      .out_ready(burst_pop),
      .out_data (burst),
      /* verilator lint_off PINCONNECTEMPTY */
      .level    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // beats: a read for each written sector, a zero strobe for a sector between them
  assign sector = burst.first + offset;
  assign sector_dirty = burst.mask[sector];
  assign w_room = 32'(w_level) + 32'(pending_valid) < W_DEPTH;
  assign db_read_valid = burst_valid && w_room && sector_dirty;
  assign db_read_slot = burst.slot[sector];
  assign beat_issue = burst_valid && w_room && (!sector_dirty || db_read_ready);
  assign burst_pop = beat_issue && (sector == burst.last);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offset <= '0;
      pending_valid <= 1'b0;
      pending_gap <= 1'b0;
      pending_last <= 1'b0;
    end else begin
      if (burst_pop) offset <= '0;
      else if (beat_issue) offset <= offset + 2'd1;
      pending_valid <= beat_issue;
      if (beat_issue) begin
        pending_gap  <= !sector_dirty;
        pending_last <= burst_pop;
      end
    end
  end

  always_comb begin
    w_next = '0;
    w_next.data = pending_gap ? '0 : db_read_data;
    w_next.strb = pending_gap ? '0 : '1;
    w_next.last = pending_last;
  end

  bk_fifo #(
      .T    (axi_w_t),
      .DEPTH(W_DEPTH)
  ) u_w_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (pending_valid),
      /* verilator lint_off PINCONNECTEMPTY */
      .in_ready (),
      /* verilator lint_on PINCONNECTEMPTY */
      .in_data  (w_next),
      .out_valid(axi_w_valid),
      .out_ready(axi_w_ready),
      .out_data (axi_w),
      .level    (w_level)
  );

  // write records and B
  always_ff @(posedge clk) begin
    if (id_take) begin
      id_entry[id_next] <= wr.entry;
      id_line[id_next]  <= wr.line;
      id_mask[id_next]  <= wr.mask;
    end
  end

  assign axi_b_ready = enable;
  assign b_take = axi_b_valid && axi_b_ready;
  assign b_id = ID_W'(axi_b.id);
  // an id given back in this cycle has nothing outstanding any more
  assign b_known = (32'(axi_b.id) < IDS) && in_flight[b_id] && !(id_give && (done_id == b_id));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight  <= '0;
      done_valid <= 1'b0;
    end else begin
      if (id_give) in_flight[done_id] <= 1'b0;
      if (id_take) in_flight[id_next] <= 1'b1;
      done_valid <= b_take;
    end
  end

  always_ff @(posedge clk) begin
    if (b_take) begin
      done_id <= b_id;
      done_known <= b_known;
      done_error <= axi_b.resp[1];
    end
  end

  assign id_give = done_valid && done_known;
  assign wdone_valid = id_give;
  always_comb begin
    wdone.entry  = id_entry[done_id];
    wdone.mask   = id_mask[done_id];
    wdone.status = done_error ? BKH_ERR : BKH_OK;
  end

  assign err_valid = done_valid && (!done_known || done_error);
  always_comb begin
    err = '0;
    err.code = done_known ? BKH_ERR_AXI_WRITE : BKH_ERR_AXI_ID;
    err.addr = done_known ? {id_line[done_id], 8'd0} : '0;
  end

`ifndef SYNTHESIS
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_aw_valid && !axi_aw_ready |=> axi_aw_valid && $stable(
      axi_aw
  ));
  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_w_valid && !axi_w_ready |=> axi_w_valid && $stable(
      axi_w
  ));
  a_wr_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_valid && !wr_ready |=> wr_valid && $stable(
      wr
  ));
  a_wr_has_sectors :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |-> wr.mask != '0);
  a_w_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) pending_valid |-> 32'(w_level) < W_DEPTH);
  a_id_unique :
  assert property (@(posedge clk) disable iff (!rst_n) id_take |-> !in_flight[id_next]);
  a_burst_inside_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_aw_valid |-> 32'(axi_aw.addr[7:6]) + 32'(axi_aw.len) < BKH_SECTORS);
  a_beat_inside_burst :
  assert property (@(posedge clk) disable iff (!rst_n) burst_valid |-> sector <= burst.last);
  a_closed_before_init :
  assert property (@(posedge clk) disable iff (!rst_n) !enable |-> !axi_b_ready && !wr_ready);
  a_give_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) id_give |-> in_flight[done_id]);
`endif

endmodule
