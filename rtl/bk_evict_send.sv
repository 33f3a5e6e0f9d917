module bk_evict_send
  import bk_pkg::*;
#(
    parameter bk_cfg_t CFG = BK_CFG_DEFAULT
) (
    input logic clk,
    input logic rst_n,

    // freeze of a fully captured entry
    output logic                              freeze_ready,
    input  logic                              freeze,
    input  logic [ bk_clog2(CFG.victims)-1:0] freeze_victim,
    input  logic [bk_clog2(CFG.trackers)-1:0] freeze_tracker,
    input  logic [            BK_SECTORS-1:0] held          [CFG.victims],

    // settle cycle and empty messages
    output logic                              fresh_valid,
    output logic [ bk_clog2(CFG.victims)-1:0] fresh_victim,
    output logic [bk_clog2(CFG.trackers)-1:0] fresh_tracker,
    output logic                              drop_valid,
    output logic [ bk_clog2(CFG.victims)-1:0] drop_victim,
    output logic [bk_clog2(CFG.trackers)-1:0] drop_tracker,

    // victim array reads
    output logic                             rd_valid,
    output logic [                      1:0] rd_sector,
    output logic [bk_clog2(CFG.victims)-1:0] rd_victim,
    input  logic                             rd_grant,
    input  logic [       BK_SECTOR_BITS-1:0] bank_data[BK_SECTORS],

    // sectors of the message, ascending
    output logic                              out_valid,
    input  logic                              out_ready,
    output logic [        BK_SECTOR_BITS-1:0] out_data,
    output logic [ bk_clog2(CFG.victims)-1:0] out_victim,
    output logic [bk_clog2(CFG.trackers)-1:0] out_tracker,
    output logic [                       1:0] out_sector,
    output logic                              out_first,
    output logic                              out_last
);

  localparam int unsigned VICTIM_IDX_W = bk_clog2(CFG.victims);
  localparam int unsigned TRACKER_IDX_W = bk_clog2(CFG.trackers);
  localparam int unsigned OUT_DEPTH = 2;

  typedef struct packed {
    logic [BK_SECTOR_BITS-1:0] data;
    logic [VICTIM_IDX_W-1:0]   victim;
    logic [TRACKER_IDX_W-1:0]  tracker;
    logic [1:0]                sector;
    logic                      first;
    logic                      last;
  } sector_t;

  // freeze stage
  logic                              stage_valid;
  logic                              stage_settled;
  logic    [       VICTIM_IDX_W-1:0] stage_victim;
  logic    [      TRACKER_IDX_W-1:0] stage_tracker;
  logic    [         BK_SECTORS-1:0] stage_held;
  logic                              stage_drop;
  logic                              stage_move;

  // read issue stage
  logic                              issue_valid;
  logic    [       VICTIM_IDX_W-1:0] issue_victim;
  logic    [      TRACKER_IDX_W-1:0] issue_tracker;
  logic    [         BK_SECTORS-1:0] issue_left;
  logic                              issue_first;
  logic    [                    1:0] issue_sector;
  logic    [         BK_SECTORS-1:0] issue_rest;
  logic                              issue_fire;
  logic                              issue_done;

  // read in flight
  logic                              read_valid;
  logic    [       VICTIM_IDX_W-1:0] read_victim;
  logic    [      TRACKER_IDX_W-1:0] read_tracker;
  logic    [                    1:0] read_sector;
  logic                              read_first;
  logic                              read_last;

  logic    [                    1:0] occupancy;
  logic    [$clog2(OUT_DEPTH+1)-1:0] level;
  logic                              push_ready;
  logic                              pop;
  sector_t                           push_sector;
  sector_t                           head_sector;

  assign stage_held = held[stage_victim];
  assign stage_drop = stage_valid && stage_settled && stage_held == '0;
  assign stage_move = stage_valid && stage_settled && stage_held != '0 && (!issue_valid || issue_done);
  assign freeze_ready = !stage_valid || stage_drop || stage_move;

  assign fresh_valid = stage_valid && !stage_settled;
  assign fresh_victim = stage_victim;
  assign fresh_tracker = stage_tracker;
  assign drop_valid = stage_drop;
  assign drop_victim = stage_victim;
  assign drop_tracker = stage_tracker;

  // lowest sector left
  always_comb begin
    issue_sector = '0;
    for (int s = BK_SECTORS - 1; s >= 0; s--) begin
      if (issue_left[s]) issue_sector = 2'(s);
    end
    issue_rest = issue_left;
    issue_rest[issue_sector] = 1'b0;
  end

  // a read is issued only when its sector has room in the output buffer, so the buffer never
  // refuses a push.
  assign rd_valid = issue_valid && occupancy < 2'(OUT_DEPTH);
  assign rd_sector = issue_sector;
  assign rd_victim = issue_victim;
  assign issue_fire = rd_valid && rd_grant;
  assign issue_done = issue_fire && issue_rest == '0;

  assign pop = out_valid && out_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid <= 1'b0;
      stage_settled <= 1'b0;
      issue_valid <= 1'b0;
      issue_left <= '0;
      issue_first <= 1'b0;
      read_valid <= 1'b0;
      occupancy <= '0;
    end else begin
      if (freeze) begin
        stage_valid   <= 1'b1;
        stage_settled <= 1'b0;
      end else if (stage_drop || stage_move) begin
        stage_valid <= 1'b0;
      end else if (stage_valid) begin
        stage_settled <= 1'b1;
      end

      if (stage_move) begin
        issue_valid <= 1'b1;
        issue_left  <= stage_held;
        issue_first <= 1'b1;
      end else if (issue_done) begin
        issue_valid <= 1'b0;
      end else if (issue_fire) begin
        issue_left  <= issue_rest;
        issue_first <= 1'b0;
      end

      read_valid <= issue_fire;
      occupancy  <= occupancy + 2'(issue_fire) - 2'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (freeze) begin
      stage_victim  <= freeze_victim;
      stage_tracker <= freeze_tracker;
    end
    if (stage_move) begin
      issue_victim  <= stage_victim;
      issue_tracker <= stage_tracker;
    end
    if (issue_fire) begin
      read_victim  <= issue_victim;
      read_tracker <= issue_tracker;
      read_sector  <= issue_sector;
      read_first   <= issue_first;
      read_last    <= issue_rest == '0;
    end
  end

  // output buffer
  always_comb begin
    push_sector.data = bank_data[read_sector];
    push_sector.victim = read_victim;
    push_sector.tracker = read_tracker;
    push_sector.sector = read_sector;
    push_sector.first = read_first;
    push_sector.last = read_last;
  end

  bk_fifo #(
      .T    (sector_t),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (read_valid),
      .in_ready (push_ready),
      .in_data  (push_sector),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (head_sector),
      .level    (level)
  );

  assign out_data = head_sector.data;
  assign out_victim = head_sector.victim;
  assign out_tracker = head_sector.tracker;
  assign out_sector = head_sector.sector;
  assign out_first = head_sector.first;
  assign out_last = head_sector.last;

`ifndef SYNTHESIS
  a_push_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) read_valid |-> push_ready);
  a_freeze_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n) freeze |-> freeze_ready);
  a_occupancy_counts :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(occupancy) == 32'(level) + 32'(read_valid));
  a_issue_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) issue_valid |-> issue_left != '0);
  logic    out_hold;
  sector_t out_prev;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_hold <= 1'b0;
    else out_hold <= out_valid && !out_ready;
  end

  always_ff @(posedge clk) out_prev <= head_sector;

  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n) out_hold |-> out_valid && head_sector == out_prev);
`endif

endmodule
