module bk_host_req
  import bk_pkg::*;
#(
    parameter logic [BK_AGENT_W-1:0] AGENT_ID = '0
) (
    input logic clk,
    input logic rst_n,
    input logic enable,

    // sources
    input  logic          own_valid,
    input  bk_own_req_t   own,
    output logic          own_ready,
    input  logic          flp_own_valid,
    input  bk_own_req_t   flp_own,
    output logic          flp_own_ready,
    input  logic          wbf_valid,
    input  bk_hreq_flit_t wbf,
    output logic          wbf_ready,

    // flip requests sent, for the response checks
    output logic        flip_sent_valid,
    output bk_own_req_t flip_sent,

    output logic          hreq_valid,
    output bk_hreq_flit_t hreq,
    input  logic          hreq_ready
);

  localparam int unsigned SOURCES = 3;
  localparam int unsigned SRC_OWN = 0;
  localparam int unsigned SRC_FLIP = 1;
  localparam int unsigned SRC_WB = 2;

  logic          [SOURCES-1:0] request;
  logic          [SOURCES-1:0] grant;
  logic                        load;
  logic                        fire;
  logic                        wb_open;
  bk_hreq_flit_t               flit;

  function automatic bk_hreq_flit_t single_flit(input bk_own_req_t req);
    bk_hreq_flit_t result;
    result = '0;
    result.agent = AGENT_ID;
    result.op = req.op;
    result.txn = req.txn;
    result.line = req.line;
    result.mask = req.mask;
    result.nodata = req.nodata && (req.op == BK_HREQ_UPGRADE);
    result.last = 1'b1;
    return result;
  endfunction

  // a write-back keeps the channel until its last flit
  always_comb begin
    request = '0;
    if (enable) begin
      request[SRC_WB] = wbf_valid;
      if (!wb_open) begin
        request[SRC_OWN]  = own_valid;
        request[SRC_FLIP] = flp_own_valid;
      end
    end
  end

  bk_rr_arb #(
      .N(SOURCES)
  ) u_arb (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (request),
      .grant(grant),
      .take (fire && !(grant[SRC_WB] && !wbf.last))
  );

  assign load = !hreq_valid || hreq_ready;
  assign fire = load && (|grant);
  assign own_ready = load && grant[SRC_OWN];
  assign flp_own_ready = load && grant[SRC_FLIP];
  assign wbf_ready = load && grant[SRC_WB];

  always_comb begin
    flit = single_flit(own);
    if (grant[SRC_FLIP]) flit = single_flit(flp_own);
    if (grant[SRC_WB]) begin
      flit = wbf;
      flit.agent = AGENT_ID;
    end
  end

  // output register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hreq_valid <= 1'b0;
      wb_open <= 1'b0;
    end else begin
      if (load) hreq_valid <= fire;
      if (wbf_valid && wbf_ready) wb_open <= !wbf.last;
    end
  end

  always_ff @(posedge clk) begin
    if (fire) hreq <= flit;
  end

  assign flip_sent_valid = flp_own_valid && flp_own_ready;
  assign flip_sent = flp_own;

`ifndef SYNTHESIS
  logic          hold;
  bk_hreq_flit_t held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) hold <= 1'b0;
    else hold <= hreq_valid && !hreq_ready;
  end

  always_ff @(posedge clk) held <= hreq;

  a_hreq_stable :
  assert property (@(posedge clk) disable iff (!rst_n) hold |-> hreq_valid && hreq == held);
  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant));
  a_own_single :
  assert property (@(posedge clk) disable iff (!rst_n) own_valid |-> own.op != BK_HREQ_WRITEBACK);
  a_wb_kept_together :
  assert property (@(posedge clk) disable iff (!rst_n) wb_open |-> !own_ready && !flp_own_ready);
  a_wbf_is_writeback :
  assert property (@(posedge clk) disable iff (!rst_n) wbf_valid |-> wbf.op == BK_HREQ_WRITEBACK);
`endif

endmodule
