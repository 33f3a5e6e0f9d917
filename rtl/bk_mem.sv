module bk_mem
  import bk_pkg::*;
#(
    parameter bk_cfg_t CFG = BK_CFG_DEFAULT
) (
    input logic clk,
    input logic rst_n,

    // axi4 manager
    output logic       axi_ar_valid,
    output bk_axi_ax_t axi_ar,
    input  logic       axi_ar_ready,
    input  logic       axi_r_valid,
    input  bk_axi_r_t  axi_r,
    output logic       axi_r_ready,
    output logic       axi_aw_valid,
    output bk_axi_ax_t axi_aw,
    input  logic       axi_aw_ready,
    output logic       axi_w_valid,
    output bk_axi_w_t  axi_w,
    input  logic       axi_w_ready,
    input  logic       axi_b_valid,
    input  bk_axi_b_t  axi_b,
    output logic       axi_b_ready,

    // reads and write-backs
    input  logic        mrd_valid,
    input  bk_mem_rd_t  mrd,
    output logic        mrd_ready,
    output logic        mfill_valid,
    output bk_fill_t    mfill,
    input  logic        mfill_ready,
    input  logic        mwb_valid,
    input  bk_mem_wb_t  mwb,
    output logic        mwb_ready,
    output logic        mwb_done_valid,
    output bk_wb_done_t mwb_done,

    // bias table lookups, line in the arbitration cycle, answer in T1
    input  logic [BK_LINE_W-1:0]          bias_line   [BK_PIPES],
    input  logic [BK_LINE_W-1:0]          bias_t1_line[BK_PIPES],
    output logic [BK_PIPES-1:0]           bias_device,
    input  logic [BK_ADDR_W-1:28]         window_base,
    input  logic                          window_en,
    output logic                          init_done,

    // bias flips
    input  logic                          flip_cmd_valid,
    input  logic [BK_PAGE_W-1:0]          flip_cmd_page,
    input  logic                          flip_cmd_device,
    output logic                          flip_busy,
    output logic                          flip_done,
    output logic                          flip_refused,
    output logic                          flip_active,
    output logic [BK_PAGE_LINE_W-1:0]     flip_page,
    input  logic                          mshr_page_busy,
    input  logic                          evict_page_busy,
    output logic        [BK_PIPES-1:0]    flp_valid,
    output bk_pipe_op_t                   flp_op          [BK_PIPES],
    input  logic        [BK_PIPES-1:0]    flp_grant,
    input  logic        [BK_PIPES-1:0]    probe_res_valid,
    input  bk_probe_res_t                 probe_res       [BK_PIPES],
    output logic                          flp_own_valid,
    output bk_own_req_t                   flp_own,
    input  logic                          flp_own_ready,
    input  logic                          flp_grant_valid,
    input  bk_ack_t                       flp_grant_ack,

    output bk_evt_t evt,
    output logic    err_valid,
    output bk_err_t err
);

  localparam int unsigned ROW_BITS = 256;
  localparam int unsigned PAGE_W = bk_clog2(CFG.bias_pages);

  logic [ROW_BITS-1:0] row_data    [BK_PIPES];
  logic [BK_PIPES-1:0] table_write;
  logic [PAGE_W-1:0]   table_page;
  logic [ROW_BITS-1:0] table_data;
  logic                fill_event;
  logic                flip_changed;
  logic                write_err_valid;
  bk_err_t             write_err;
  logic    [2:0]       err_raise;
  bk_err_t             err_new       [3];
  bk_err_t             err_slot      [4];
  logic    [1:0]       err_head;
  logic    [2:0]       err_count;
  logic                read_err_valid;
  bk_err_t             read_err;
  logic                err_room;

  bk_mem_axi_rd #(
      .CFG(CFG)
  ) u_axi_rd (
      .clk         (clk),
      .rst_n       (rst_n),
      .enable      (init_done),
      .err_room    (err_room),
      .mrd_valid   (mrd_valid),
      .mrd         (mrd),
      .mrd_ready   (mrd_ready),
      .axi_ar_valid(axi_ar_valid),
      .axi_ar      (axi_ar),
      .axi_ar_ready(axi_ar_ready),
      .axi_r_valid (axi_r_valid),
      .axi_r       (axi_r),
      .axi_r_ready (axi_r_ready),
      .mfill_valid (mfill_valid),
      .mfill       (mfill),
      .mfill_ready (mfill_ready),
      .err_valid   (read_err_valid),
      .err         (read_err),
      .fill_event  (fill_event)
  );

  bk_mem_axi_wr #(
      .CFG(CFG)
  ) u_axi_wr (
      .clk           (clk),
      .rst_n         (rst_n),
      .enable        (init_done),
      .err_room      (err_room),
      .mwb_valid     (mwb_valid),
      .mwb           (mwb),
      .mwb_ready     (mwb_ready),
      .axi_aw_valid  (axi_aw_valid),
      .axi_aw        (axi_aw),
      .axi_aw_ready  (axi_aw_ready),
      .axi_w_valid   (axi_w_valid),
      .axi_w         (axi_w),
      .axi_w_ready   (axi_w_ready),
      .axi_b_valid   (axi_b_valid),
      .axi_b         (axi_b),
      .axi_b_ready   (axi_b_ready),
      .mwb_done_valid(mwb_done_valid),
      .mwb_done      (mwb_done),
      .err_valid     (write_err_valid),
      .err           (write_err)
  );

  bk_mem_bias #(
      .CFG(CFG)
  ) u_bias (
      .clk        (clk),
      .rst_n      (rst_n),
      .bias_line  (bias_line),
      .bias_t1_line(bias_t1_line),
      .bias_device(bias_device),
      .window_base(window_base),
      .window_en  (window_en),
      .init_done  (init_done),
      .row_data   (row_data),
      .table_write(table_write),
      .table_page (table_page),
      .table_data (table_data)
  );

  bk_mem_flip #(
      .CFG(CFG)
  ) u_flip (
      .clk            (clk),
      .rst_n          (rst_n),
      .flip_cmd_valid (flip_cmd_valid),
      .flip_cmd_page  (flip_cmd_page),
      .flip_cmd_device(flip_cmd_device),
      .window_base    (window_base),
      .window_en      (window_en),
      .init_done      (init_done),
      .flip_busy      (flip_busy),
      .flip_done      (flip_done),
      .flip_changed   (flip_changed),
      .flip_refused   (flip_refused),
      .flip_active    (flip_active),
      .flip_page      (flip_page),
      .mshr_page_busy (mshr_page_busy),
      .evict_page_busy(evict_page_busy),
      .flp_valid      (flp_valid),
      .flp_op         (flp_op),
      .flp_grant      (flp_grant),
      .probe_res_valid(probe_res_valid),
      .probe_res      (probe_res),
      .flp_own_valid  (flp_own_valid),
      .flp_own        (flp_own),
      .flp_own_ready  (flp_own_ready),
      .flp_grant_valid(flp_grant_valid),
      .flp_grant_ack  (flp_grant_ack),
      .row_data       (row_data),
      .table_write    (table_write),
      .table_page     (table_page),
      .table_data     (table_data)
  );

  // events and errors
  always_comb begin
    evt = '0;
    evt.fills_mem = {1'b0, fill_event};
    evt.flips = flip_changed;
  end

  // errors of one cycle queue up and leave one a cycle
  assign err_raise = {flip_refused, write_err_valid, read_err_valid};
  assign err_new[0] = read_err;
  assign err_new[1] = write_err;
  assign err_new[2] = '{code: BK_ERR_FLIP_BUSY, addr: '0};

  always_comb begin
    err_valid = (err_count != '0);
    err = err_slot[err_head];
  end

  // R and B wait while errors queue up, so that a stream of failed beats cannot overrun the
  // queue. Refusals need no room of their own because APB brings at most one every other cycle.
  assign err_room = 32'(err_count) + 32'(read_err_valid) + 32'(write_err_valid) <= 1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_head <= '0;
      err_count <= '0;
    end else begin
      logic [2:0] pushes;
      pushes = 3'(err_raise[0]) + 3'(err_raise[1]) + 3'(err_raise[2]);
      if (err_valid) err_head <= err_head + 2'd1;
      err_count <= err_count + pushes - 3'(err_valid);
    end
  end

  always_ff @(posedge clk) begin
    logic [1:0] tail;
    tail = err_head + err_count[1:0];
    for (int source = 0; source < 3; source++) begin
      if (err_raise[source]) begin
        err_slot[tail] <= err_new[source];
        tail = tail + 2'd1;
      end
    end
  end

`ifndef SYNTHESIS
  error_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(err_count) - 32'(err_valid) + 32'(err_raise[0])
                   + 32'(err_raise[1]) + 32'(err_raise[2]) <= 4);
`endif

endmodule
