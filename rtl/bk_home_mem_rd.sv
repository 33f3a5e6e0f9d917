module bk_home_mem_rd
  import bk_home_pkg::*;
#(
    parameter bk_home_cfg_t CFG = BKH_CFG_DEFAULT,
    parameter type axi_ax_t = bk_home_axi_ax_t,
    parameter type axi_r_t = bk_home_axi_r_t
) (
    input logic clk,
    input logic rst_n,
    input logic enable,

    input  logic        rd_valid,
    input  bkh_mem_rd_t rd,
    output logic        rd_ready,

    // slots for the requested sectors, taken with the request
    output logic                                   alloc_valid,
    output logic [BKH_SECTORS-1:0]                 alloc_mask,
    input  logic                                   alloc_ready,
    input  logic [BKH_SECTORS-1:0][BKH_SLOT_W-1:0] alloc_slot,

    output logic    axi_ar_valid,
    output axi_ax_t axi_ar,
    input  logic    axi_ar_ready,
    input  logic    axi_r_valid,
    input  axi_r_t  axi_r,
    output logic    axi_r_ready,

    output logic                       db_claim,
    output logic                       db_write,
    output logic [     BKH_SLOT_W-1:0] db_write_slot,
    output logic [BKH_SECTOR_BITS-1:0] db_write_data,

    output logic           rdata_valid,
    output bkh_mem_rdata_t rdata,

    output logic     err_valid,
    output bkh_err_t err,
    output logic     ar_sent
);

  localparam int unsigned IDS = CFG.axi_reads;
  localparam int unsigned ID_W = (IDS > 1) ? $clog2(IDS) : 1;

  typedef struct packed {
    logic [BKH_ENTRY_W-1:0]                 entry;
    logic [BKH_LINE_W-1:0]                  line;
    logic [BKH_SECTORS-1:0]                 mask;
    logic [1:0]                             first;
    logic [BKH_SECTORS-1:0][BKH_SLOT_W-1:0] slot;
  } burst_t;

  logic                          id_valid;
  logic    [           ID_W-1:0] id_next;
  logic                          id_take;
  logic                          id_give;
  logic    [           ID_W-1:0] id_give_index;

  logic    [                1:0] first_sector;
  logic    [                1:0] last_sector;
  axi_ax_t                       ar_next;
  logic                          ar_room;
  burst_t                        burst_next;

  logic    [            IDS-1:0] in_flight;
  logic    [                1:0] beat          [IDS];
  logic                          r_take;
  logic    [           ID_W-1:0] r_id;
  logic                          r_known;

  logic                          beat_valid;
  logic    [           ID_W-1:0] beat_id;
  logic                          beat_known;
  logic    [                1:0] beat_offset;
  logic                          beat_error;
  logic                          beat_last;
  logic    [BKH_SECTOR_BITS-1:0] beat_data;
  burst_t                        beat_burst;
  logic    [                1:0] beat_sector;
  logic                          beat_wanted;

  // ids freed by the last beat of their burst
  bk_home_mem_ids #(
      .IDS(IDS)
  ) u_ids (
      .clk       (clk),
      .rst_n     (rst_n),
      .take_valid(id_valid),
      .take      (id_take),
      .take_id   (id_next),
      .give      (id_give),
      .give_id   (id_give_index)
  );

  // one burst from the lowest to the highest requested sector
  always_comb begin
    first_sector = 2'd0;
    last_sector  = 2'd0;
    for (int sector = BKH_SECTORS - 1; sector >= 0; sector--) begin
      if (rd.mask[sector]) first_sector = 2'(sector);
    end
    for (int sector = 0; sector < BKH_SECTORS; sector++) begin
      if (rd.mask[sector]) last_sector = 2'(sector);
    end
  end

  always_comb begin
    ar_next = '0;
    ar_next.id = BKH_AXI_ID_W'(id_next);
    ar_next.addr = {rd.line, first_sector, 6'd0};
    ar_next.len = 8'(last_sector - first_sector);
    ar_next.size = BKH_AXI_SIZE_64B;
    ar_next.burst = BKH_AXI_BURST_INCR;
  end

  assign alloc_valid = enable && rd_valid && id_valid && ar_room;
  assign alloc_mask = rd.mask;
  assign id_take = alloc_valid && alloc_ready;
  assign rd_ready = id_take;

  always_comb begin
    burst_next.entry = rd.entry;
    burst_next.line  = rd.line;
    burst_next.mask  = rd.mask;
    burst_next.first = first_sector;
    burst_next.slot  = alloc_slot;
  end

  bk_fifo #(
      .T    (axi_ax_t),
      .DEPTH(2)
  ) u_ar_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (id_take),
      .in_ready (ar_room),
      .in_data  (ar_next),
      .out_valid(axi_ar_valid),
      .out_ready(axi_ar_ready),
      .out_data (axi_ar),
      /* verilator lint_off PINCONNECTEMPTY */
      .level    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign ar_sent = axi_ar_valid && axi_ar_ready;

  // burst records, read back by every beat
  bk_ram_2p #(
      .DEPTH(IDS),
      .WIDTH($bits(burst_t))
  ) u_bursts (
      .clk  (clk),
      .re   (r_take),
      .raddr(r_id),
      .rdata(beat_burst),
      .we   (id_take),
      .waddr(id_next),
      .wdata(burst_next)
  );

  // read data is never held back for room, the slots were taken with the request
  assign axi_r_ready = enable;
  assign r_take = axi_r_valid && axi_r_ready;
  assign r_id = ID_W'(axi_r.id);
  // an id given back in this cycle has nothing outstanding any more
  assign r_known = (32'(axi_r.id) < IDS) && in_flight[r_id] && !(id_give && (id_give_index == r_id));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight <= '0;
      for (int id = 0; id < IDS; id++) beat[id] <= '0;
      beat_valid <= 1'b0;
    end else begin
      if (id_give) in_flight[id_give_index] <= 1'b0;
      if (id_take) in_flight[id_next] <= 1'b1;
      if (r_take && r_known) beat[r_id] <= axi_r.last ? 2'd0 : beat[r_id] + 2'd1;
      beat_valid <= r_take;
    end
  end

  always_ff @(posedge clk) begin
    if (r_take) begin
      beat_id <= r_id;
      beat_known <= r_known;
      beat_offset <= beat[r_id];
      beat_error <= axi_r.resp[1];
      beat_last <= axi_r.last;
      beat_data <= axi_r.data;
    end
  end

  // beat stage: sector, slot and the report to the tables
  assign beat_sector = beat_burst.first + beat_offset;
  assign beat_wanted = beat_valid && beat_known && beat_burst.mask[beat_sector];
  assign id_give = beat_valid && beat_known && beat_last;
  assign id_give_index = beat_id;

  assign db_claim = beat_valid;
  assign db_write = beat_wanted;
  assign db_write_slot = beat_burst.slot[beat_sector];
  assign db_write_data = beat_data;

  assign rdata_valid = beat_wanted;
  always_comb begin
    rdata.entry  = beat_burst.entry;
    rdata.sector = beat_sector;
    rdata.slot   = beat_burst.slot[beat_sector];
    rdata.status = beat_error ? BKH_ERR : BKH_OK;
  end

  // unknown ids and error responses of requested beats
  assign err_valid = beat_valid && (!beat_known || (beat_wanted && beat_error));
  always_comb begin
    err = '0;
    err.code = beat_known ? BKH_ERR_AXI_READ : BKH_ERR_AXI_ID;
    err.addr = beat_known ? {beat_burst.line, 8'd0} : '0;
  end

`ifndef SYNTHESIS
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_ar_valid && !axi_ar_ready |=> axi_ar_valid && $stable(
      axi_ar
  ));
  a_rd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_valid && !rd_ready |=> rd_valid && $stable(
      rd
  ));
  a_rd_has_sectors :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid |-> rd.mask != '0);
  a_burst_inside_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_ar_valid |-> 32'(axi_ar.addr[7:6]) + 32'(axi_ar.len) < BKH_SECTORS);
  a_id_unique :
  assert property (@(posedge clk) disable iff (!rst_n) id_take |-> !in_flight[id_next]);
  a_beats_inside_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid && beat_known |-> 32'(beat_burst.first) + 32'(beat_offset) < BKH_SECTORS);
  a_closed_before_init :
  assert property (@(posedge clk) disable iff (!rst_n) !enable |-> !axi_r_ready && !rd_ready);
  a_beat_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid && beat_known |-> in_flight[beat_id]);
`endif

endmodule
