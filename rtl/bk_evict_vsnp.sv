module bk_evict_vsnp
  import bk_pkg::*;
#(
    parameter bk_cfg_t CFG = BK_CFG_DEFAULT
) (
    input logic clk,
    input logic rst_n,

    // sectors taken by snoops whose data sits in the victim array
    input logic [             BK_PIPES-1:0] job_valid,
    input logic [          BK_SNP_ID_W-1:0] job_snp_id[BK_PIPES],
    input logic [           BK_SECTORS-1:0] job_mask  [BK_PIPES],
    input logic [bk_clog2(CFG.victims)-1:0] job_owner [BK_PIPES][BK_SECTORS],

    // victim array reads
    output logic                             rd_valid,
    output logic [                      1:0] rd_sector,
    output logic [bk_clog2(CFG.victims)-1:0] rd_victim,
    input  logic                             rd_grant,
    input  logic [       BK_SECTOR_BITS-1:0] bank_data[BK_SECTORS],

    output logic            vsnp_data_valid,
    output bk_sector_data_t vsnp_data,
    input  logic            vsnp_data_ready
);

  localparam int unsigned VICTIM_IDX_W = bk_clog2(CFG.victims);
  localparam int unsigned OUT_DEPTH = 2;

  // each job takes at least one held sector, so at most four jobs per victim entry can wait.
  localparam int unsigned JOB_DEPTH = 4 * CFG.victims;

  typedef struct packed {
    logic [BK_SNP_ID_W-1:0]                  snp_id;
    logic [BK_SECTORS-1:0]                   mask;
    logic [BK_SECTORS-1:0][VICTIM_IDX_W-1:0] owner;
  } job_t;

  job_t            [           BK_PIPES-1:0]                   job_in;
  job_t            [           BK_PIPES-1:0]                   job_head;
  logic            [           BK_PIPES-1:0]                   job_ready;
  logic            [           BK_PIPES-1:0]                   job_staged;
  logic            [           BK_PIPES-1:0]                   job_waiting;
  logic            [           BK_PIPES-1:0]                   job_pop;

  logic                                                        active_valid;
  logic            [        BK_SNP_ID_W-1:0]                   active_snp_id;
  logic            [         BK_SECTORS-1:0][VICTIM_IDX_W-1:0] active_owner;
  logic            [         BK_SECTORS-1:0]                   active_left;
  logic            [                    1:0]                   active_sector;
  logic            [         BK_SECTORS-1:0]                   active_rest;
  logic                                                        issue_fire;
  logic                                                        active_done;
  logic                                                        load;
  logic                                                        load_pipe;
  logic                                                        turn;

  logic                                                        read_valid;
  logic            [                    1:0]                   read_sector;
  logic            [        BK_SNP_ID_W-1:0]                   read_snp_id;
  logic            [                    1:0]                   occupancy;
  logic            [$clog2(OUT_DEPTH+1)-1:0]                   level;
  logic                                                        push_ready;
  bk_sector_data_t                                             push_data;

  // one job queue per pipe. A job enters a cycle after its take to keep the take path short.
  for (genvar p = 0; p < BK_PIPES; p++) begin : g_jobs
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) job_staged[p] <= 1'b0;
      else job_staged[p] <= job_valid[p];
    end

    always_ff @(posedge clk) begin
      job_in[p].snp_id <= job_snp_id[p];
      job_in[p].mask   <= job_mask[p];
      for (int s = 0; s < BK_SECTORS; s++) job_in[p].owner[s] <= job_owner[p][s];
    end

    bk_fifo #(
        .T    (job_t),
        .DEPTH(JOB_DEPTH)
    ) u_jobs (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (job_staged[p]),
        .in_ready (job_ready[p]),
        .in_data  (job_in[p]),
        .out_valid(job_waiting[p]),
        .out_ready(job_pop[p]),
        .out_data (job_head[p]),
        // the depth bounds the jobs, so the level is not needed.
        /* verilator lint_off PINCONNECTEMPTY */
        .level    ()
        /* verilator lint_on PINCONNECTEMPTY */
    );
  end

  // lowest sector left
  always_comb begin
    active_sector = '0;
    for (int s = BK_SECTORS - 1; s >= 0; s--) begin
      if (active_left[s]) active_sector = 2'(s);
    end
    active_rest = active_left;
    active_rest[active_sector] = 1'b0;
  end

  assign rd_valid = active_valid && occupancy < 2'(OUT_DEPTH);
  assign rd_sector = active_sector;
  assign rd_victim = active_owner[active_sector];
  assign issue_fire = rd_valid && rd_grant;
  assign active_done = issue_fire && active_rest == '0;

  // next job
  assign load = (!active_valid || active_done) && job_waiting != '0;
  assign load_pipe = (job_waiting == 2'b10) || (job_waiting == 2'b11 && turn);
  assign job_pop[0] = load && !load_pipe;
  assign job_pop[1] = load && load_pipe;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_valid <= 1'b0;
      active_left <= '0;
      turn <= 1'b0;
      read_valid <= 1'b0;
      occupancy <= '0;
    end else begin
      if (load) begin
        active_valid <= 1'b1;
        active_left  <= job_head[load_pipe].mask;
        turn         <= !load_pipe;
      end else if (active_done) begin
        active_valid <= 1'b0;
      end else if (issue_fire) begin
        active_left <= active_rest;
      end
      read_valid <= issue_fire;
      occupancy  <= occupancy + 2'(issue_fire) - 2'(vsnp_data_valid && vsnp_data_ready);
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      active_snp_id <= job_head[load_pipe].snp_id;
      active_owner  <= job_head[load_pipe].owner;
    end
    if (issue_fire) begin
      read_sector <= active_sector;
      read_snp_id <= active_snp_id;
    end
  end

  // output buffer
  always_comb begin
    push_data.tag = read_snp_id;
    push_data.sector = read_sector;
    push_data.data = bank_data[read_sector];
  end

  bk_fifo #(
      .T    (bk_sector_data_t),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (read_valid),
      .in_ready (push_ready),
      .in_data  (push_data),
      .out_valid(vsnp_data_valid),
      .out_ready(vsnp_data_ready),
      .out_data (vsnp_data),
      .level    (level)
  );

`ifndef SYNTHESIS
  for (genvar p = 0; p < BK_PIPES; p++) begin : g_check
    a_job_room :
    assert property (@(posedge clk) disable iff (!rst_n) job_staged[p] |-> job_ready[p]);
    a_job_not_empty :
    assert property (@(posedge clk) disable iff (!rst_n) job_valid[p] |-> job_mask[p] != '0);
  end
  a_occupancy_counts :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(occupancy) == 32'(level) + 32'(read_valid));
  a_push_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) read_valid |-> push_ready);
  a_active_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) active_valid |-> active_left != '0);
  logic            vsnp_hold;
  bk_sector_data_t vsnp_prev;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) vsnp_hold <= 1'b0;
    else vsnp_hold <= vsnp_data_valid && !vsnp_data_ready;
  end

  always_ff @(posedge clk) vsnp_prev <= vsnp_data;

  a_vsnp_stable :
  assert property (@(posedge clk) disable iff (!rst_n) vsnp_hold |-> vsnp_data_valid && vsnp_data == vsnp_prev);
`endif

endmodule
