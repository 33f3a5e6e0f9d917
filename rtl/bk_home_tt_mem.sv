module bk_home_tt_mem
  import bk_home_pkg::*;
  import bk_home_tt_pkg::*;
#(
    parameter bk_home_cfg_t CFG = BKH_CFG_DEFAULT,
    parameter int unsigned ENTRIES = 256
) (
    input logic clk,
    input logic rst_n,

    input bkh_mem_rd_t rc[ENTRIES],
    input bkh_mem_wr_t wc[ENTRIES],

    // requests taken from their entries
    output logic                   rp_valid,
    output logic [BKH_ENTRY_W-1:0] rp_entry,
    output logic [BKH_SECTORS-1:0] rp_mask,
    output logic                   wp_valid,
    output logic [BKH_ENTRY_W-1:0] wp_entry,
    output logic [BKH_SECTORS-1:0] wp_mask,

    output logic        rd_valid,
    input  logic        rd_ready,
    output bkh_mem_rd_t rd,
    output logic        wr_valid,
    input  logic        wr_ready,
    output bkh_mem_wr_t wr
);

  localparam int unsigned READERS = CFG.txns;
  localparam int unsigned ENTRY_IDX_W = $clog2(ENTRIES);

  // reads, from transaction entries only
  logic [READERS-1:0] rd_req;
  logic rd_any;
  logic [$clog2(READERS)-1:0] rd_index;
  logic rd_load;

  always_comb begin
    for (int e = 0; e < READERS; e++) rd_req[e] = rc[e].mask != '0;
  end

  bk_home_tt_pick #(
      .N(READERS)
  ) u_rd_pick (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (rd_req),
      .take (rd_load),
      .valid(rd_any),
      .index(rd_index)
  );

  assign rd_load  = rd_any && (!rd_valid || rd_ready);
  assign rp_valid = rd_load;
  assign rp_entry = BKH_ENTRY_W'(rd_index);
  assign rp_mask  = rc[rd_index].mask;

  // writes, from every entry
  logic [ENTRIES-1:0] wr_req;
  logic wr_any;
  logic [ENTRY_IDX_W-1:0] wr_index;
  logic wr_load;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) wr_req[e] = wc[e].mask != '0;
  end

  bk_home_tt_pick #(
      .N(ENTRIES)
  ) u_wr_pick (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (wr_req),
      .take (wr_load),
      .valid(wr_any),
      .index(wr_index)
  );

  assign wr_load  = wr_any && (!wr_valid || wr_ready);
  assign wp_valid = wr_load;
  assign wp_entry = BKH_ENTRY_W'(wr_index);
  assign wp_mask  = wc[wr_index].mask;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid <= 1'b0;
      wr_valid <= 1'b0;
    end else begin
      if (rd_load) begin
        rd_valid <= 1'b1;
      end else if (rd_ready) begin
        rd_valid <= 1'b0;
      end
      if (wr_load) begin
        wr_valid <= 1'b1;
      end else if (wr_ready) begin
        wr_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rd_load) begin
      rd <= rc[rd_index];
    end
    if (wr_load) begin
      wr <= wc[wr_index];
    end
  end

`ifndef SYNTHESIS
  a_rd_stable :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid && !rd_ready |=> $stable(rd));
  a_wr_stable :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid && !wr_ready |=> $stable(wr));
  a_rd_mask :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid |-> rd.mask != '0);
  a_wr_mask :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |-> wr.mask != '0);
`endif

endmodule
