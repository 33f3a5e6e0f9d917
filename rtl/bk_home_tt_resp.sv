module bk_home_tt_resp
  import bk_home_pkg::*;
  import bk_home_tt_pkg::*;
#(
    parameter bk_home_cfg_t CFG = BKH_CFG_DEFAULT,
    parameter int unsigned ENTRIES = 256
) (
    input logic clk,
    input logic rst_n,

    // grants and write-back acknowledges ready in the entries
    input logic                         gc_valid[ENTRIES],
    input bkh_grant_t                   gc      [ENTRIES],
    input logic       [BKH_SECTORS-1:0] gc_mask [ENTRIES],
    input logic                         gc_wback[ENTRIES],

    output logic                   gp_valid,
    output logic [BKH_ENTRY_W-1:0] gp_entry,
    output logic [BKH_SECTORS-1:0] gp_mask,
    output logic [BKH_SECTORS-1:0] gp_datamask,
    output logic                   gp_wback,

    // error grants and acknowledges that need no entry
    input logic           now_valid,
    input logic           now_wback,
    input bkh_tt_waiter_t now,

    output logic       grant_valid,
    input  logic       grant_ready,
    output bkh_grant_t grant,

    output logic error_grant
);

  localparam int unsigned ENTRY_IDX_W = $clog2(ENTRIES);
  // every record of every agent, a request and a write-back each
  localparam int unsigned QUEUE_DEPTH = CFG.agents * 2 * BKH_REQ_IDS;

  // entry pick
  logic [ENTRIES-1:0] req;
  logic entry_any;
  logic [ENTRY_IDX_W-1:0] entry_index;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) req[e] = gc_valid[e];
  end

  bk_home_tt_pick #(
      .N(ENTRIES)
  ) u_pick (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (req),
      .take (gp_valid),
      .valid(entry_any),
      .index(entry_index)
  );

  // queue of answers without an entry
  logic queue_valid;
  logic queue_ready;
  logic queue_wback;
  bkh_tt_waiter_t queue_out;
  bkh_grant_t queue_grant;

  bk_home_tt_respq #(
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (now_valid),
      .in_wback (now_wback),
      .in_data  (now),
      .out_valid(queue_valid),
      .out_ready(queue_ready),
      .out_wback(queue_wback),
      .out_data (queue_out)
  );

  always_comb begin
    queue_grant = '0;
    queue_grant.agent = queue_out.rec[BKH_REC_W-1:BKH_TXN_W];
    queue_grant.txn = queue_out.rec[BKH_TXN_W-1:0];
    if (queue_wback) begin
      queue_grant.op = BKH_RSP_WB_ACK;
      queue_grant.status = BKH_OK;
    end else begin
      queue_grant.op = BKH_RSP_GRANT;
      queue_grant.granted = queue_out.mask;
      queue_grant.status = BKH_ERR;
    end
  end

  // output register, the two sources in turn
  logic out_free;
  logic queue_turn;
  logic take_queue;
  logic take_entry;

  assign out_free = !grant_valid || grant_ready;
  assign take_queue = out_free && queue_valid && (queue_turn || !entry_any);
  assign take_entry = out_free && entry_any && !take_queue;
  assign queue_ready = take_queue;

  assign gp_valid = take_entry;
  assign gp_entry = BKH_ENTRY_W'(entry_index);
  assign gp_mask = gc_mask[entry_index];
  assign gp_datamask = gc[entry_index].datamask;
  assign gp_wback = gc_wback[entry_index];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_valid <= 1'b0;
      queue_turn  <= 1'b0;
      error_grant <= 1'b0;
    end else begin
      if (take_queue || take_entry) begin
        grant_valid <= 1'b1;
        queue_turn  <= take_entry;
      end else if (grant_ready) begin
        grant_valid <= 1'b0;
      end
      error_grant <= (take_queue && !queue_wback) ||
          (take_entry && !gc_wback[entry_index] && (gc[entry_index].status == BKH_ERR));
    end
  end

  always_ff @(posedge clk) begin
    if (take_queue) begin
      grant <= queue_grant;
    end else if (take_entry) begin
      grant <= gc[entry_index];
    end
  end

`ifndef SYNTHESIS
  a_grant_stable :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid && !grant_ready |=> grant_valid && $stable(
      grant
  ));
  a_excl_granted :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_valid && (grant.op == BKH_RSP_GRANT) |->
      ((grant.excl | grant.datamask) & ~grant.granted) == '0);
  a_grant_sectors :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_valid && (grant.op == BKH_RSP_GRANT) |-> grant.granted != '0);
`endif

endmodule
