module bk_host
  import bk_pkg::*;
#(
    parameter bk_cfg_t CFG = BK_CFG_DEFAULT,
    parameter logic [BK_AGENT_W-1:0] AGENT_ID = '0
) (
    input logic clk,
    input logic rst_n,
    input logic enable,

    // host port
    output logic          hreq_valid,
    output bk_hreq_flit_t hreq,
    input  logic          hreq_ready,
    input  logic          hrsp_valid,
    input  bk_hrsp_flit_t hrsp,
    output logic          hrsp_ready,
    input  logic          snp_valid,
    input  bk_snp_t       snp,
    output logic          snp_ready,
    output logic          srsp_valid,
    output bk_srsp_flit_t srsp,
    input  logic          srsp_ready,

    // ownership requests and completion acknowledges
    input  logic        own_valid,
    input  bk_own_req_t own,
    output logic        own_ready,
    input  logic        ack_valid,
    input  bk_ack_t     ack,
    output logic        ack_ready,
    input  logic        flp_own_valid,
    input  bk_own_req_t flp_own,
    output logic        flp_own_ready,
    output logic        flp_grant_valid,
    output bk_ack_t     flp_grant,

    // write-backs from the victim buffer
    input  logic          wbf_valid,
    input  bk_hreq_flit_t wbf,
    output logic          wbf_ready,
    output logic          wback_valid,
    output bk_wb_done_t   wback,

    // grants into the fill path
    output logic     hfill_valid,
    output bk_fill_t hfill,
    input  logic     hfill_ready,

    // snoops through the tag pipes
    output logic            [  BK_PIPES-1:0] snp_cand_valid,
    output bk_pipe_op_t                      snp_cand       [  BK_PIPES],
    input  logic            [  BK_PIPES-1:0] snp_grant,
    output logic            [BK_SECTORS-1:0] snp_hold,
    input  logic            [  BK_PIPES-1:0] snp_res_valid,
    input  bk_snp_res_t                      snp_res        [  BK_PIPES],
    input  logic            [BK_SECTORS-1:0] snp_data_valid,
    input  bk_sector_data_t                  snp_data       [BK_SECTORS],
    input  logic                             vsnp_data_valid,
    input  bk_sector_data_t                  vsnp_data,
    output logic                             vsnp_data_ready,

    output bk_evt_t evt,
    output logic    err_valid,
    output bk_err_t err
);

  logic        flip_sent_valid;
  bk_own_req_t flip_sent;
  logic        fack_valid;
  bk_ack_t     fack;
  logic        fack_ready;
  logic        rsp_err_valid;
  bk_err_t     rsp_err;
  logic        rsp_err_taken;
  logic        snp_err_valid;
  bk_err_t     snp_err;
  logic        snp_err_taken;
  logic        err_turn;

  // request channel
  bk_host_req #(
      .AGENT_ID(AGENT_ID)
  ) u_req (
      .clk            (clk),
      .rst_n          (rst_n),
      .enable         (enable),
      .own_valid      (own_valid),
      .own            (own),
      .own_ready      (own_ready),
      .flp_own_valid  (flp_own_valid),
      .flp_own        (flp_own),
      .flp_own_ready  (flp_own_ready),
      .wbf_valid      (wbf_valid),
      .wbf            (wbf),
      .wbf_ready      (wbf_ready),
      .flip_sent_valid(flip_sent_valid),
      .flip_sent      (flip_sent),
      .hreq_valid     (hreq_valid),
      .hreq           (hreq),
      .hreq_ready     (hreq_ready)
  );

  // response channel
  bk_host_rsp u_rsp (
      .clk            (clk),
      .rst_n          (rst_n),
      .enable         (enable),
      .hrsp_valid     (hrsp_valid),
      .hrsp           (hrsp),
      .hrsp_ready     (hrsp_ready),
      .hfill_valid    (hfill_valid),
      .hfill          (hfill),
      .hfill_ready    (hfill_ready),
      .wback_valid    (wback_valid),
      .wback          (wback),
      .flip_sent_valid(flip_sent_valid),
      .flip_sent      (flip_sent),
      .flp_grant_valid(flp_grant_valid),
      .flp_grant      (flp_grant),
      .fack_valid     (fack_valid),
      .fack           (fack),
      .fack_ready     (fack_ready),
      .err_valid      (rsp_err_valid),
      .err            (rsp_err),
      .err_taken      (rsp_err_taken)
  );

  // snoops and the snoop-response channel
  bk_host_snp #(
      .AGENT_ID(AGENT_ID)
  ) u_snp (
      .clk            (clk),
      .rst_n          (rst_n),
      .enable         (enable),
      .snp_valid      (snp_valid),
      .snp            (snp),
      .snp_ready      (snp_ready),
      .snp_cand_valid (snp_cand_valid),
      .snp_cand       (snp_cand),
      .snp_grant      (snp_grant),
      .snp_hold       (snp_hold),
      .snp_res_valid  (snp_res_valid),
      .snp_res        (snp_res),
      .snp_data_valid (snp_data_valid),
      .snp_data       (snp_data),
      .vsnp_data_valid(vsnp_data_valid),
      .vsnp_data      (vsnp_data),
      .vsnp_data_ready(vsnp_data_ready),
      .ack_valid      (ack_valid),
      .ack            (ack),
      .ack_ready      (ack_ready),
      .fack_valid     (fack_valid),
      .fack           (fack),
      .fack_ready     (fack_ready),
      .srsp_valid     (srsp_valid),
      .srsp           (srsp),
      .srsp_ready     (srsp_ready),
      .err_valid      (snp_err_valid),
      .err            (snp_err),
      .err_taken      (snp_err_taken)
  );

  // one error a cycle, the two sources take turns
  assign rsp_err_taken = rsp_err_valid && (!snp_err_valid || err_turn);
  assign snp_err_taken = snp_err_valid && !rsp_err_taken;
  assign err_valid = rsp_err_valid || snp_err_valid;
  assign err = rsp_err_taken ? rsp_err : snp_err;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) err_turn <= 1'b0;
    else if (rsp_err_valid && snp_err_valid) err_turn <= !err_turn;
  end

  assign evt = '0;

`ifndef SYNTHESIS
  a_ack_txn :
  assert property (@(posedge clk) disable iff (!rst_n) ack_valid |-> 32'(ack.txn) < CFG.mshrs);
  a_err_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) !(rsp_err_taken && snp_err_taken));
`endif

endmodule
