module bk_data_merge
  import bk_pkg::*;
#(
    parameter int unsigned ROW_W = 11
) (
    input logic clk,
    input logic rst_n,

    input logic                             in_valid,
    input bk_eng_op_e                       in_op,
    input logic        [         ROW_W-1:0] in_row,
    input logic        [BK_SECTOR_BITS-1:0] in_old,
    input bk_st_data_t                      in_store,

    output logic                      out_valid,
    output logic [         ROW_W-1:0] out_row,
    output logic [BK_SECTOR_BITS-1:0] out_data
);

  localparam int unsigned Lanes = BK_SECTOR_BITS / 32;
  localparam int unsigned Depth = BK_RMW_LAT - 1;
  localparam int unsigned LaneStages = 4;

  if (Depth != LaneStages) begin : g_depth_check
    $error(
        "the accumulate lane has %0d stages, which needs BK_RMW_LAT = %0d",
        LaneStages,
        LaneStages + 1
    );
  end

  logic [Depth-1:0] valid;
  logic [ROW_W-1:0] row          [Depth];
  logic [Depth-1:0] stage_enable;

  // valid and row pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid <= '0;
    end else begin
      valid <= {valid[Depth-2:0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) row[0] <= in_row;
    for (int i = 1; i < Depth; i++) begin
      if (valid[i-1]) row[i] <= row[i-1];
    end
  end

  assign stage_enable = {valid[Depth-2:0], in_valid};
  assign out_valid = valid[Depth-1];
  assign out_row = row[Depth-1];

  // lanes
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lanes
    bk_data_lane u_lane (
        .clk         (clk),
        .stage_enable(stage_enable),
        .op          (in_op),
        .strobe      (in_store.strb[4*lane+:4]),
        .old_value   (in_old[32*lane+:32]),
        .store_value (in_store.data[32*lane+:32]),
        .result      (out_data[32*lane+:32])
    );
  end

`ifndef SYNTHESIS
  a_input_known :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> !$isunknown({in_op, in_row}));
`endif

endmodule
