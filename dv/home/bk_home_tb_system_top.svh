  // bk_home behind the routers of the two instances; its other agent ports stay idle
  localparam bk_home_pkg::bk_home_cfg_t HOME_CFG = bk_home_pkg::BKH_CFG_DEFAULT;
  localparam int HOME_AGENTS = HOME_CFG.agents;

  logic [HOME_AGENTS-1:0] home_req_valid;
  bk_hreq_flit_t          home_req        [HOME_AGENTS];
  logic [HOME_AGENTS-1:0] home_req_ready;
  logic [HOME_AGENTS-1:0] home_rsp_valid;
  bk_hrsp_flit_t          home_rsp        [HOME_AGENTS];
  logic [HOME_AGENTS-1:0] home_rsp_ready;
  logic [HOME_AGENTS-1:0] home_snp_valid;
  bk_snp_t                home_snp        [HOME_AGENTS];
  logic [HOME_AGENTS-1:0] home_snp_ready;
  logic [HOME_AGENTS-1:0] home_srsp_valid;
  bk_srsp_flit_t          home_srsp       [HOME_AGENTS];
  logic [HOME_AGENTS-1:0] home_srsp_ready;

  logic       home_ar_valid;
  bk_axi_ax_t home_ar;
  logic       home_ar_ready;
  logic       home_r_valid;
  bk_axi_r_t  home_r;
  logic       home_r_ready;
  logic       home_aw_valid;
  bk_axi_ax_t home_aw;
  logic       home_aw_ready;
  logic       home_w_valid;
  bk_axi_w_t  home_w;
  logic       home_w_ready;
  logic       home_b_valid;
  bk_axi_b_t  home_b;
  logic       home_b_ready;

  logic        home_psel;
  logic        home_penable;
  logic        home_pwrite;
  logic [11:0] home_paddr;
  logic [31:0] home_pwdata;
  logic [3:0]  home_pstrb;
  logic [2:0]  home_pprot;
  logic [31:0] home_prdata;
  logic        home_pready;
  logic        home_pslverr;
  logic        home_irq;

  for (genvar inst = 0; inst < AGENTS; inst++) begin : g_router
    bk_home_tb_router u_router (
        .clk         (clk),
        .rst_n       (rst_n),
        .window_base (window_base),
        .window_on   (1'b1),
        .c_req_valid (host_req_valid[inst]),
        .c_req       (host_req[inst]),
        .c_req_ready (host_req_ready[inst]),
        .c_rsp_valid (host_rsp_valid[inst]),
        .c_rsp       (host_rsp[inst]),
        .c_rsp_ready (host_rsp_ready[inst]),
        .c_snp_valid (host_snp_valid[inst]),
        .c_snp       (host_snp[inst]),
        .c_snp_ready (host_snp_ready[inst]),
        .c_srsp_valid(host_srsp_valid[inst]),
        .c_srsp      (host_srsp[inst]),
        .c_srsp_ready(host_srsp_ready[inst]),
        .m_req_valid (model_req_valid[inst]),
        .m_req       (model_req[inst]),
        .m_req_ready (model_req_ready[inst]),
        .m_rsp_valid (model_rsp_valid[inst]),
        .m_rsp       (model_rsp[inst]),
        .m_rsp_ready (model_rsp_ready[inst]),
        .m_snp_valid (model_snp_valid[inst]),
        .m_snp       (model_snp[inst]),
        .m_snp_ready (model_snp_ready[inst]),
        .m_srsp_valid(model_srsp_valid[inst]),
        .m_srsp      (model_srsp[inst]),
        .m_srsp_ready(model_srsp_ready[inst]),
        .h_req_valid (home_req_valid[inst]),
        .h_req       (home_req[inst]),
        .h_req_ready (home_req_ready[inst]),
        .h_rsp_valid (home_rsp_valid[inst]),
        .h_rsp       (home_rsp[inst]),
        .h_rsp_ready (home_rsp_ready[inst]),
        .h_snp_valid (home_snp_valid[inst]),
        .h_snp       (home_snp[inst]),
        .h_snp_ready (home_snp_ready[inst]),
        .h_srsp_valid(home_srsp_valid[inst]),
        .h_srsp      (home_srsp[inst]),
        .h_srsp_ready(home_srsp_ready[inst])
    );
  end

  for (genvar port = AGENTS; port < HOME_AGENTS; port++) begin : g_home_idle
    assign home_req_valid[port] = 1'b0;
    assign home_req[port] = '0;
    assign home_rsp_ready[port] = 1'b1;
    assign home_snp_ready[port] = 1'b1;
    assign home_srsp_valid[port] = 1'b0;
    assign home_srsp[port] = '0;
  end

  bk_home #(
      .CFG        (HOME_CFG),
      .req_flit_t (bk_hreq_flit_t),
      .rsp_flit_t (bk_hrsp_flit_t),
      .snp_t      (bk_snp_t),
      .srsp_flit_t(bk_srsp_flit_t),
      .axi_ax_t   (bk_axi_ax_t),
      .axi_w_t    (bk_axi_w_t),
      .axi_r_t    (bk_axi_r_t),
      .axi_b_t    (bk_axi_b_t)
  ) u_home (
      .clk           (clk),
      .rst_n         (rst_n),
      .agt_req_valid (home_req_valid),
      .agt_req       (home_req),
      .agt_req_ready (home_req_ready),
      .agt_rsp_valid (home_rsp_valid),
      .agt_rsp       (home_rsp),
      .agt_rsp_ready (home_rsp_ready),
      .agt_snp_valid (home_snp_valid),
      .agt_snp       (home_snp),
      .agt_snp_ready (home_snp_ready),
      .agt_srsp_valid(home_srsp_valid),
      .agt_srsp      (home_srsp),
      .agt_srsp_ready(home_srsp_ready),
      .axi_ar_valid  (home_ar_valid),
      .axi_ar        (home_ar),
      .axi_ar_ready  (home_ar_ready),
      .axi_r_valid   (home_r_valid),
      .axi_r         (home_r),
      .axi_r_ready   (home_r_ready),
      .axi_aw_valid  (home_aw_valid),
      .axi_aw        (home_aw),
      .axi_aw_ready  (home_aw_ready),
      .axi_w_valid   (home_w_valid),
      .axi_w         (home_w),
      .axi_w_ready   (home_w_ready),
      .axi_b_valid   (home_b_valid),
      .axi_b         (home_b),
      .axi_b_ready   (home_b_ready),
      .apb_psel      (home_psel),
      .apb_penable   (home_penable),
      .apb_pwrite    (home_pwrite),
      .apb_paddr     (home_paddr),
      .apb_pwdata    (home_pwdata),
      .apb_pstrb     (home_pstrb),
      .apb_pprot     (home_pprot),
      .apb_prdata    (home_prdata),
      .apb_pready    (home_pready),
      .apb_pslverr   (home_pslverr),
      .irq           (home_irq)
  );

  bk_home_tb_sysmem u_home_mem (
      .clk     (clk),
      .rst_n   (rst_n),
      .ar_valid(home_ar_valid),
      .ar      (home_ar),
      .ar_ready(home_ar_ready),
      .r_valid (home_r_valid),
      .r       (home_r),
      .r_ready (home_r_ready),
      .aw_valid(home_aw_valid),
      .aw      (home_aw),
      .aw_ready(home_aw_ready),
      .w_valid (home_w_valid),
      .w       (home_w),
      .w_ready (home_w_ready),
      .b_valid (home_b_valid),
      .b       (home_b),
      .b_ready (home_b_ready)
  );

  bk_home_tb_apb u_home_apb (
      .clk    (clk),
      .psel   (home_psel),
      .penable(home_penable),
      .pwrite (home_pwrite),
      .paddr  (home_paddr),
      .pwdata (home_pwdata),
      .pstrb  (home_pstrb),
      .pprot  (home_pprot),
      .prdata (home_prdata),
      .pready (home_pready),
      .pslverr(home_pslverr)
  );
