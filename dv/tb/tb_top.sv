// bench records carry whole messages and requests, of which each check reads only some fields
/* verilator lint_off UNUSEDSIGNAL */
module tb_top
  import bk_pkg::*;
  import bk_tb_pkg::*;
#(
    parameter bit SMALL = 0,
    parameter bit FAKE = 0,
    parameter string DEFAULT_TEST = "smoke"
);

  localparam bk_cfg_t CFG = SMALL ? BK_CFG_SMALL : BK_CFG_DEFAULT;

  logic   clk;
  // the bench drives reset from its test sequence and also samples it in its monitors
  /* verilator lint_off SYNCASYNCNET */
  logic   rst_n;
  /* verilator lint_on SYNCASYNCNET */
  longint since_reset;
  logic   init_busy;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) since_reset <= 0;
    else since_reset <= since_reset + 1;
  end

  assign init_busy = !rst_n || since_reset < longint'(CFG.init_cycles);

  // host port
  logic [AGENTS-1:0] host_req_valid;
  bk_hreq_flit_t host_req[AGENTS];
  logic [AGENTS-1:0] host_req_ready;
  logic [AGENTS-1:0] host_rsp_valid;
  bk_hrsp_flit_t host_rsp[AGENTS];
  logic [AGENTS-1:0] host_rsp_ready;
  logic [AGENTS-1:0] host_snp_valid;
  bk_snp_t host_snp[AGENTS];
  logic [AGENTS-1:0] host_snp_ready;
  logic [AGENTS-1:0] host_srsp_valid;
  bk_srsp_flit_t host_srsp[AGENTS];
  logic [AGENTS-1:0] host_srsp_ready;

  // the host model's side of the host ports; with BK_TB_HOME a router per instance sends the window
  // lines to bk_home instead
  logic [AGENTS-1:0] model_req_valid;
  bk_hreq_flit_t model_req[AGENTS];
  logic [AGENTS-1:0] model_req_ready;
  logic [AGENTS-1:0] model_rsp_valid;
  bk_hrsp_flit_t model_rsp[AGENTS];
  logic [AGENTS-1:0] model_rsp_ready;
  logic [AGENTS-1:0] model_snp_valid;
  bk_snp_t model_snp[AGENTS];
  logic [AGENTS-1:0] model_snp_ready;
  logic [AGENTS-1:0] model_srsp_valid;
  bk_srsp_flit_t model_srsp[AGENTS];
  logic [AGENTS-1:0] model_srsp_ready;

  bk_tb_host #(
      .MSHRS(CFG.mshrs),
      .TRACKERS(CFG.trackers)
  ) u_host (
      .clk       (clk),
      .rst_n     (rst_n),
      .req_valid (model_req_valid),
      .req       (model_req),
      .req_ready (model_req_ready),
      .rsp_valid (model_rsp_valid),
      .rsp       (model_rsp),
      .rsp_ready (model_rsp_ready),
      .snp_valid (model_snp_valid),
      .snp       (model_snp),
      .snp_ready (model_snp_ready),
      .srsp_valid(model_srsp_valid),
      .srsp      (model_srsp),
      .srsp_ready(model_srsp_ready)
  );

`ifdef BK_TB_HOME
  `include "bk_home_tb_system_top.svh"
`else
  assign model_req_valid = host_req_valid;
  assign model_req = host_req;
  assign host_req_ready = model_req_ready;
  assign host_rsp_valid = model_rsp_valid;
  assign host_rsp = model_rsp;
  assign model_rsp_ready = host_rsp_ready;
  assign host_snp_valid = model_snp_valid;
  assign host_snp = model_snp;
  assign model_snp_ready = host_snp_ready;
  assign model_srsp_valid = host_srsp_valid;
  assign model_srsp = host_srsp;
  assign host_srsp_ready = model_srsp_ready;
`endif

  for (genvar inst = 0; inst < AGENTS; inst++) begin : g_inst
    logic [BK_PORTS-1:0] eng_req_valid;
    bk_eng_req_t eng_req[BK_PORTS];
    logic [BK_PORTS-1:0] eng_req_ready;
    logic [BK_PORTS-1:0] eng_rsp_valid;
    bk_eng_rsp_t eng_rsp[BK_PORTS];
    logic [BK_PORTS-1:0] eng_rsp_ready;
    logic axi_ar_valid;
    bk_axi_ax_t axi_ar;
    logic axi_ar_ready;
    logic axi_r_valid;
    bk_axi_r_t axi_r;
    logic axi_r_ready;
    logic axi_aw_valid;
    bk_axi_ax_t axi_aw;
    logic axi_aw_ready;
    logic axi_w_valid;
    bk_axi_w_t axi_w;
    logic axi_w_ready;
    logic axi_b_valid;
    bk_axi_b_t axi_b;
    logic axi_b_ready;
    logic apb_psel;
    logic apb_penable;
    logic apb_pwrite;
    logic [11:0] apb_paddr;
    logic [31:0] apb_pwdata;
    logic [3:0] apb_pstrb;
    logic [2:0] apb_pprot;
    logic [31:0] apb_prdata;
    logic apb_pready;
    logic apb_pslverr;
    logic irq;
    // parks of the tag pipes, so that a directed test can show that it built its pattern
    logic [BK_PIPES-1:0] fp_park_valid;
    bk_park_t fp_park[BK_PIPES];
    // replays of each pipe that hold a claim on the slot table
    logic [BK_PIPES-1:0] fp_replay_claim;

    if (FAKE) begin : g_fake
      bk_tb_fake_cache #(
          .AGENT_ID(inst)
      ) u_dut (
          .clk            (clk),
          .rst_n          (rst_n),
          .init_busy      (init_busy),
          .eng_req_valid  (eng_req_valid),
          .eng_req        (eng_req),
          .eng_req_ready  (eng_req_ready),
          .eng_rsp_valid  (eng_rsp_valid),
          .eng_rsp        (eng_rsp),
          .eng_rsp_ready  (eng_rsp_ready),
          .host_req_valid (host_req_valid[inst]),
          .host_req       (host_req[inst]),
          .host_req_ready (host_req_ready[inst]),
          .host_rsp_valid (host_rsp_valid[inst]),
          .host_rsp       (host_rsp[inst]),
          .host_rsp_ready (host_rsp_ready[inst]),
          .host_snp_valid (host_snp_valid[inst]),
          .host_snp       (host_snp[inst]),
          .host_snp_ready (host_snp_ready[inst]),
          .host_srsp_valid(host_srsp_valid[inst]),
          .host_srsp      (host_srsp[inst]),
          .host_srsp_ready(host_srsp_ready[inst])
      );
      assign axi_ar_valid = 1'b0;
      assign axi_ar = '0;
      assign axi_r_ready = !init_busy;
      assign axi_aw_valid = 1'b0;
      assign axi_aw = '0;
      assign axi_w_valid = 1'b0;
      assign axi_w = '0;
      assign axi_b_ready = !init_busy;
      assign apb_prdata = '0;
      assign apb_pready = !init_busy;
      assign apb_pslverr = 1'b0;
      assign irq = 1'b0;
      assign fp_park_valid = '0;
      assign fp_replay_claim = '0;
      for (genvar pipe = 0; pipe < BK_PIPES; pipe++) begin : g_fp_park
        assign fp_park[pipe] = '0;
      end
    end else begin : g_dut
      assign fp_park_valid = u_dut.park_valid;
      for (genvar pipe = 0; pipe < BK_PIPES; pipe++) begin : g_fp_claim
        assign fp_replay_claim[pipe] = u_dut.u_port.claim_valid[2+pipe] &&
            u_dut.u_port.claim_holder[2+pipe] >= 3'(bk_port_pkg::C_REP) &&
            u_dut.u_port.claim_holder[2+pipe] < 3'(bk_port_pkg::C_REP + BK_PORTS);
      end
      for (genvar pipe = 0; pipe < BK_PIPES; pipe++) begin : g_fp_park
        assign fp_park[pipe] = u_dut.park[pipe];
      end
      bk_cache #(
          .AGENT_ID(BK_AGENT_W'(inst)),
          .CFG     (CFG)
      ) u_dut (
          .clk            (clk),
          .rst_n          (rst_n),
          .eng_req_valid  (eng_req_valid),
          .eng_req        (eng_req),
          .eng_req_ready  (eng_req_ready),
          .eng_rsp_valid  (eng_rsp_valid),
          .eng_rsp        (eng_rsp),
          .eng_rsp_ready  (eng_rsp_ready),
          .host_req_valid (host_req_valid[inst]),
          .host_req       (host_req[inst]),
          .host_req_ready (host_req_ready[inst]),
          .host_rsp_valid (host_rsp_valid[inst]),
          .host_rsp       (host_rsp[inst]),
          .host_rsp_ready (host_rsp_ready[inst]),
          .host_snp_valid (host_snp_valid[inst]),
          .host_snp       (host_snp[inst]),
          .host_snp_ready (host_snp_ready[inst]),
          .host_srsp_valid(host_srsp_valid[inst]),
          .host_srsp      (host_srsp[inst]),
          .host_srsp_ready(host_srsp_ready[inst]),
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

    for (genvar port = 0; port < BK_PORTS; port++) begin : g_port
      bk_tb_engine #(
          .INST(inst),
          .PORT(port)
      ) u_engine (
          .clk      (clk),
          .rst_n    (rst_n),
          .req_valid(eng_req_valid[port]),
          .req      (eng_req[port]),
          .req_ready(eng_req_ready[port]),
          .rsp_valid(eng_rsp_valid[port]),
          .rsp      (eng_rsp[port]),
          .rsp_ready(eng_rsp_ready[port])
      );

      bk_tb_chan_sva #(
          .WIDTH($bits(bk_eng_req_t)),
          .DUT_READY(1),
          .NAME("engine request")
      ) u_sva_eng_req (
          .clk      (clk),
          .rst_n    (rst_n),
          .init_busy(init_busy),
          .valid    (eng_req_valid[port]),
          .ready    (eng_req_ready[port]),
          .payload  (eng_req[port])
      );

      bk_tb_chan_sva #(
          .WIDTH($bits(bk_eng_rsp_t)),
          .DUT_READY(0),
          .NAME("engine response")
      ) u_sva_eng_rsp (
          .clk      (clk),
          .rst_n    (rst_n),
          .init_busy(init_busy),
          .valid    (eng_rsp_valid[port]),
          .ready    (eng_rsp_ready[port]),
          .payload  (eng_rsp[port])
      );
    end

    bk_tb_mem #(
        .INST(inst)
    ) u_mem (
        .clk     (clk),
        .rst_n   (rst_n),
        .ar_valid(axi_ar_valid),
        .ar      (axi_ar),
        .ar_ready(axi_ar_ready),
        .r_valid (axi_r_valid),
        .r       (axi_r),
        .r_ready (axi_r_ready),
        .aw_valid(axi_aw_valid),
        .aw      (axi_aw),
        .aw_ready(axi_aw_ready),
        .w_valid (axi_w_valid),
        .w       (axi_w),
        .w_ready (axi_w_ready),
        .b_valid (axi_b_valid),
        .b       (axi_b),
        .b_ready (axi_b_ready)
    );

    bk_tb_apb #(
        .INST(inst)
    ) u_apb (
        .clk    (clk),
        .rst_n  (rst_n),
        .psel   (apb_psel),
        .penable(apb_penable),
        .pwrite (apb_pwrite),
        .paddr  (apb_paddr),
        .pwdata (apb_pwdata),
        .pstrb  (apb_pstrb),
        .pprot  (apb_pprot),
        .prdata (apb_prdata),
        .pready (apb_pready),
        .pslverr(apb_pslverr)
    );

    // functional coverage, of the real block only, because Verilator drops a covergroup that is
    // never sampled and then writes garbage counts for it
    if (!FAKE) begin : g_cover
      bk_tb_cover #(
          .INST(inst),
          .CFG (CFG)
      ) u_cover (
          .clk            (clk),
          .rst_n          (rst_n),
          .host_req_valid (host_req_valid[inst]),
          .host_req       (host_req[inst]),
          .host_req_ready (host_req_ready[inst]),
          .host_rsp_valid (host_rsp_valid[inst]),
          .host_rsp       (host_rsp[inst]),
          .host_rsp_ready (host_rsp_ready[inst]),
          .host_snp_valid (host_snp_valid[inst]),
          .host_snp       (host_snp[inst]),
          .host_snp_ready (host_snp_ready[inst]),
          .host_srsp_valid(host_srsp_valid[inst]),
          .host_srsp      (host_srsp[inst]),
          .host_srsp_ready(host_srsp_ready[inst]),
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
          .apb_prdata     (apb_prdata),
          .apb_pready     (apb_pready),
          .apb_pslverr    (apb_pslverr)
      );
    end

    // interface monitors
    bk_tb_chan_sva #(
        .WIDTH($bits(bk_hreq_flit_t)),
        .DUT_READY(0),
        .NAME("host request")
    ) u_sva_host_req (
        .clk      (clk),
        .rst_n    (rst_n),
        .init_busy(init_busy),
        .valid    (host_req_valid[inst]),
        .ready    (host_req_ready[inst]),
        .payload  (host_req[inst])
    );

    bk_tb_chan_sva #(
        .WIDTH($bits(bk_hrsp_flit_t)),
        .DUT_READY(1),
        .NAME("host response")
    ) u_sva_host_rsp (
        .clk      (clk),
        .rst_n    (rst_n),
        .init_busy(init_busy),
        .valid    (host_rsp_valid[inst]),
        .ready    (host_rsp_ready[inst]),
        .payload  (host_rsp[inst])
    );

    bk_tb_chan_sva #(
        .WIDTH($bits(bk_snp_t)),
        .DUT_READY(1),
        .NAME("host snoop")
    ) u_sva_host_snp (
        .clk      (clk),
        .rst_n    (rst_n),
        .init_busy(init_busy),
        .valid    (host_snp_valid[inst]),
        .ready    (host_snp_ready[inst]),
        .payload  (host_snp[inst])
    );

    bk_tb_chan_sva #(
        .WIDTH($bits(bk_srsp_flit_t)),
        .DUT_READY(0),
        .NAME("host snoop response")
    ) u_sva_host_srsp (
        .clk      (clk),
        .rst_n    (rst_n),
        .init_busy(init_busy),
        .valid    (host_srsp_valid[inst]),
        .ready    (host_srsp_ready[inst]),
        .payload  (host_srsp[inst])
    );

    bk_tb_chan_sva #(
        .WIDTH($bits(bk_axi_ax_t)),
        .DUT_READY(0),
        .NAME("axi ar")
    ) u_sva_axi_ar (
        .clk      (clk),
        .rst_n    (rst_n),
        .init_busy(init_busy),
        .valid    (axi_ar_valid),
        .ready    (axi_ar_ready),
        .payload  (axi_ar)
    );

    bk_tb_chan_sva #(
        .WIDTH($bits(bk_axi_ax_t)),
        .DUT_READY(0),
        .NAME("axi aw")
    ) u_sva_axi_aw (
        .clk      (clk),
        .rst_n    (rst_n),
        .init_busy(init_busy),
        .valid    (axi_aw_valid),
        .ready    (axi_aw_ready),
        .payload  (axi_aw)
    );

    bk_tb_chan_sva #(
        .WIDTH($bits(bk_axi_w_t)),
        .DUT_READY(0),
        .NAME("axi w")
    ) u_sva_axi_w (
        .clk      (clk),
        .rst_n    (rst_n),
        .init_busy(init_busy),
        .valid    (axi_w_valid),
        .ready    (axi_w_ready),
        .payload  (axi_w)
    );

    bk_tb_chan_sva #(
        .WIDTH($bits(bk_axi_r_t)),
        .DUT_READY(1),
        .NAME("axi r")
    ) u_sva_axi_r (
        .clk      (clk),
        .rst_n    (rst_n),
        .init_busy(init_busy),
        .valid    (axi_r_valid),
        .ready    (axi_r_ready),
        .payload  (axi_r)
    );

    bk_tb_chan_sva #(
        .WIDTH($bits(bk_axi_b_t)),
        .DUT_READY(1),
        .NAME("axi b")
    ) u_sva_axi_b (
        .clk      (clk),
        .rst_n    (rst_n),
        .init_busy(init_busy),
        .valid    (axi_b_valid),
        .ready    (axi_b_ready),
        .payload  (axi_b)
    );

    // checked by a process, because Verilator 5.052 evaluates this property with the select already
    // cleared by the driver in the cycle of ready, and so reports a drop that did not happen
    logic apb_waiting;
    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        apb_waiting <= 1'b0;
      end else begin
        if (apb_waiting && !apb_psel) tb_error("apb: select dropped before ready");
        apb_waiting <= apb_psel && !apb_pready;
      end
    end

    apb_quiet_in_init :
    assert property (@(posedge clk) (init_busy && apb_psel && apb_penable && apb_pready) |->
                     (!apb_pwrite && apb_paddr == 12'h008))
    else tb_error("apb: transfer other than a status read completed during reset or initialization");

    /* verilator lint_off BLKSEQ */
    always @(posedge clk) begin
      irq_level[inst] = irq;
      for (int port = 0; port < BK_PORTS; port++)
      if (rst_n && eng_req_ready[port] === 1'b1 && first_ready_cycle[inst*BK_PORTS+port] < 0)
        first_ready_cycle[inst*BK_PORTS+port] = cycle;
    end
    /* verilator lint_on BLKSEQ */

    irq_known :
    assert property (@(posedge clk) rst_n |-> !$isunknown(irq))
    else tb_error("irq is unknown");

    // a netlist that starts from unknown state must leave reset with its controls known
    logic [2*BK_PORTS+11:0] controls;
    assign controls = {
      eng_req_ready,
      eng_rsp_valid,
      host_req_valid[inst],
      host_rsp_ready[inst],
      host_snp_ready[inst],
      host_srsp_valid[inst],
      axi_ar_valid,
      axi_r_ready,
      axi_aw_valid,
      axi_w_valid,
      axi_b_ready,
      apb_pready,
      apb_pslverr,
      irq
    };

    controls_known :
    assert property (@(posedge clk) rst_n |-> !$isunknown(controls))
    else tb_error($sformatf("control outputs unknown: %b", controls));

    irq_low_in_init :
    assert property (@(posedge clk) init_busy |-> !irq)
    else tb_error("irq during reset or initialization");
  end

  bk_tb_tests #(
      .CFG(CFG),
      .DEFAULT_TEST(DEFAULT_TEST)
  ) u_tests (
      .clk      (clk),
      .rst_n    (rst_n),
      .init_busy(init_busy)
  );

endmodule
