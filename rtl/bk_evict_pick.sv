module bk_evict_pick
  import bk_pkg::*;
#(
    parameter bk_cfg_t CFG = BK_CFG_DEFAULT,
    localparam int unsigned VICTIM_IDX_W = bk_clog2(CFG.victims),
    localparam int unsigned TRACKER_IDX_W = bk_clog2(CFG.trackers)
) (
    input logic clk,
    input logic rst_n,

    // entry state
    input logic [CFG.victims-1:0] vb_valid,
    input logic [ BK_SECTORS-1:0] vb_held    [CFG.victims],
    input logic [ BK_SECTORS-1:0] vb_captured[CFG.victims],
    input logic [CFG.victims-1:0] vb_frozen,
    input logic [CFG.victims-1:0] vb_device,
    input logic [  BK_LINE_W-1:0] vb_line    [CFG.victims],

    // free tracker entry per pipe
    input logic [     BK_PIPES-1:0] tracker_avail,
    input logic [TRACKER_IDX_W-1:0] tracker_free [BK_PIPES],

    // freeze into the host or memory sender
    input  logic [              1:0] send_ready,
    output logic [              1:0] freeze,
    output logic [ VICTIM_IDX_W-1:0] pick_victim,
    output logic [TRACKER_IDX_W-1:0] pick_tracker
);

  localparam int unsigned VICTIMS = CFG.victims;
  localparam int unsigned SENDERS = 2;
  localparam int unsigned SEND_HOST = 0;
  localparam int unsigned SEND_MEM = 1;

  logic [     VICTIMS-1:0] send_candidate   [SENDERS];
  logic [     VICTIMS-1:0] send_grant       [SENDERS];
  logic [     SENDERS-1:0] send_any;
  logic [     SENDERS-1:0] pick_take;
  logic [VICTIM_IDX_W-1:0] candidate_victim [SENDERS];
  logic                    pick_valid;
  logic                    pick_turn;
  logic                    pick_mem;
  logic                    pick_mem_next;
  logic                    pick_live;
  logic [VICTIM_IDX_W-1:0] pick_victim_next;

  // the entry to freeze is picked a cycle ahead from state alone, so the freeze itself only
  // checks that the entry still holds sectors and that its sender is ready.
  for (genvar k = 0; k < SENDERS; k++) begin : g_pick
    always_comb begin
      for (int e = 0; e < VICTIMS; e++) begin
        send_candidate[k][e] = vb_valid[e] && !vb_frozen[e] && vb_held[e] != '0 &&
            (vb_held[e] & ~vb_captured[e]) == '0 && vb_device[e] == (k == SEND_MEM) &&
            tracker_avail[vb_line[e][0]] && !(pick_valid && pick_victim == VICTIM_IDX_W'(e));
      end
    end

    bk_rr_arb #(
        .N(VICTIMS)
    ) u_pick (
        .clk  (clk),
        .rst_n(rst_n),
        .req  (send_candidate[k]),
        .grant(send_grant[k]),
        .take (pick_take[k])
    );

    always_comb begin
      candidate_victim[k] = '0;
      for (int e = 0; e < VICTIMS; e++) begin
        if (send_grant[k][e]) candidate_victim[k] = VICTIM_IDX_W'(e);
      end
      send_any[k] = send_grant[k] != '0;
    end
  end

  assign pick_mem_next = send_any[SEND_MEM] && (!send_any[SEND_HOST] || pick_turn);
  assign pick_take[SEND_HOST] = send_any[SEND_HOST] && !pick_mem_next;
  assign pick_take[SEND_MEM] = pick_mem_next;
  assign pick_victim_next = pick_mem_next ? candidate_victim[SEND_MEM] : candidate_victim[SEND_HOST];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid <= 1'b0;
      pick_turn  <= 1'b0;
    end else begin
      pick_valid <= send_any != '0;
      if (send_any == '1) pick_turn <= !pick_turn;
    end
  end

  always_ff @(posedge clk) begin
    pick_mem <= pick_mem_next;
    pick_victim <= pick_victim_next;
    pick_tracker <= tracker_free[vb_line[pick_victim_next][0]];
  end

  assign pick_live = pick_valid && vb_valid[pick_victim] && !vb_frozen[pick_victim] &&
      vb_held[pick_victim] != '0;
  assign freeze[SEND_HOST] = pick_live && !pick_mem && send_ready[SEND_HOST];
  assign freeze[SEND_MEM] = pick_live && pick_mem && send_ready[SEND_MEM];

`ifndef SYNTHESIS
  a_one_freeze :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(freeze));
`endif

endmodule
