// The netlist of each agent is renamed bk_cache_agent0 and bk_cache_agent1, so that this module can stand in
// for the RTL under its own name and parameters.
module bk_cache
  import bk_pkg::*;
#(
    parameter logic [BK_AGENT_W-1:0] AGENT_ID = '0,
    parameter bk_cfg_t CFG = BK_CFG_DEFAULT,
    parameter type req_t = bk_eng_req_t,
    parameter type rsp_t = bk_eng_rsp_t
) (
    input logic clk,
    input logic rst_n,

    // engine ports
    input  logic [BK_PORTS-1:0] eng_req_valid,
    input  req_t                eng_req      [BK_PORTS],
    output logic [BK_PORTS-1:0] eng_req_ready,
    output logic [BK_PORTS-1:0] eng_rsp_valid,
    output rsp_t                eng_rsp      [BK_PORTS],
    input  logic [BK_PORTS-1:0] eng_rsp_ready,

    // host port
    output logic          host_req_valid,
    output bk_hreq_flit_t host_req,
    input  logic          host_req_ready,
    input  logic          host_rsp_valid,
    input  bk_hrsp_flit_t host_rsp,
    output logic          host_rsp_ready,
    input  logic          host_snp_valid,
    input  bk_snp_t       host_snp,
    output logic          host_snp_ready,
    output logic          host_srsp_valid,
    output bk_srsp_flit_t host_srsp,
    input  logic          host_srsp_ready,

    // device memory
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

    // registers
    input  logic        apb_psel,
    input  logic        apb_penable,
    input  logic        apb_pwrite,
    input  logic [11:0] apb_paddr,
    input  logic [31:0] apb_pwdata,
    input  logic [ 3:0] apb_pstrb,
    input  logic [ 2:0] apb_pprot,
    output logic [31:0] apb_prdata,
    output logic        apb_pready,
    output logic        apb_pslverr,

    output logic irq
);

  localparam int REQ_W = $bits(req_t);
  localparam int RSP_W = $bits(rsp_t);

  // the configuration the netlist was built with
`ifdef BK_GATES_REDUCED
  localparam bk_cfg_t NETLIST_CFG = BK_CFG_REDUCED;
`elsif BK_GATES_SMALL
  localparam bk_cfg_t NETLIST_CFG = BK_CFG_SMALL;
`else
  localparam bk_cfg_t NETLIST_CFG = BK_CFG_DEFAULT;
`endif

  if (CFG != NETLIST_CFG) begin : g_wrong_config
    $fatal(1, "the bench configuration differs from the one the netlist was built with");
  end

  // unpacked arrays as the netlist's flat ports, element 0 in the top bits
  logic [BK_PORTS*REQ_W-1:0] eng_req_flat;
  logic [BK_PORTS*RSP_W-1:0] eng_rsp_flat;

  for (genvar port = 0; port < BK_PORTS; port++) begin : g_flat
    assign eng_req_flat[(BK_PORTS-1-port)*REQ_W+:REQ_W] = eng_req[port];
    assign eng_rsp[port] = eng_rsp_flat[(BK_PORTS-1-port)*RSP_W+:RSP_W];
  end

  if (AGENT_ID == 0) begin : g_agent0
    bk_cache_agent0 u_netlist (
        .clk            (clk),
        .rst_n          (rst_n),
        .eng_req_valid  (eng_req_valid),
        .eng_req        (eng_req_flat),
        .eng_req_ready  (eng_req_ready),
        .eng_rsp_valid  (eng_rsp_valid),
        .eng_rsp        (eng_rsp_flat),
        .eng_rsp_ready  (eng_rsp_ready),
        .host_req_valid (host_req_valid),
        .host_req       (host_req),
        .host_req_ready (host_req_ready),
        .host_rsp_valid (host_rsp_valid),
        .host_rsp       (host_rsp),
        .host_rsp_ready (host_rsp_ready),
        .host_snp_valid (host_snp_valid),
        .host_snp       (host_snp),
        .host_snp_ready (host_snp_ready),
        .host_srsp_valid(host_srsp_valid),
        .host_srsp      (host_srsp),
        .host_srsp_ready(host_srsp_ready),
        .axi_ar_valid   (axi_ar_valid),
        .axi_ar         (axi_ar),
        .axi_ar_ready   (axi_ar_ready),
        .axi_r_valid    (axi_r_valid),
        .axi_r          (axi_r),
        .axi_r_ready    (axi_r_ready),
        .axi_aw_valid   (axi_aw_valid),
        .axi_aw         (axi_aw),
        .axi_aw_ready   (axi_aw_ready),
        .axi_w_valid    (axi_w_valid),
        .axi_w          (axi_w),
        .axi_w_ready    (axi_w_ready),
        .axi_b_valid    (axi_b_valid),
        .axi_b          (axi_b),
        .axi_b_ready    (axi_b_ready),
        .apb_psel       (apb_psel),
        .apb_penable    (apb_penable),
        .apb_pwrite     (apb_pwrite),
        .apb_paddr      (apb_paddr),
        .apb_pwdata     (apb_pwdata),
        .apb_pstrb      (apb_pstrb),
        .apb_pprot      (apb_pprot),
        .apb_prdata     (apb_prdata),
        .apb_pready     (apb_pready),
        .apb_pslverr    (apb_pslverr),
        .irq            (irq)
    );
  end else begin : g_agent1
    bk_cache_agent1 u_netlist (
        .clk            (clk),
        .rst_n          (rst_n),
        .eng_req_valid  (eng_req_valid),
        .eng_req        (eng_req_flat),
        .eng_req_ready  (eng_req_ready),
        .eng_rsp_valid  (eng_rsp_valid),
        .eng_rsp        (eng_rsp_flat),
        .eng_rsp_ready  (eng_rsp_ready),
        .host_req_valid (host_req_valid),
        .host_req       (host_req),
        .host_req_ready (host_req_ready),
        .host_rsp_valid (host_rsp_valid),
        .host_rsp       (host_rsp),
        .host_rsp_ready (host_rsp_ready),
        .host_snp_valid (host_snp_valid),
        .host_snp       (host_snp),
        .host_snp_ready (host_snp_ready),
        .host_srsp_valid(host_srsp_valid),
        .host_srsp      (host_srsp),
        .host_srsp_ready(host_srsp_ready),
        .axi_ar_valid   (axi_ar_valid),
        .axi_ar         (axi_ar),
        .axi_ar_ready   (axi_ar_ready),
        .axi_r_valid    (axi_r_valid),
        .axi_r          (axi_r),
        .axi_r_ready    (axi_r_ready),
        .axi_aw_valid   (axi_aw_valid),
        .axi_aw         (axi_aw),
        .axi_aw_ready   (axi_aw_ready),
        .axi_w_valid    (axi_w_valid),
        .axi_w          (axi_w),
        .axi_w_ready    (axi_w_ready),
        .axi_b_valid    (axi_b_valid),
        .axi_b          (axi_b),
        .axi_b_ready    (axi_b_ready),
        .apb_psel       (apb_psel),
        .apb_penable    (apb_penable),
        .apb_pwrite     (apb_pwrite),
        .apb_paddr      (apb_paddr),
        .apb_pwdata     (apb_pwdata),
        .apb_pstrb      (apb_pstrb),
        .apb_pprot      (apb_pprot),
        .apb_prdata     (apb_prdata),
        .apb_pready     (apb_pready),
        .apb_pslverr    (apb_pslverr),
        .irq            (irq)
    );
  end

endmodule
