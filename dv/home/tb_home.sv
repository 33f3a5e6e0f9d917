module tb_home
  import bk_home_pkg::*;
  import bk_home_tb_pkg::*;
#(
    parameter bk_home_cfg_t CFG = BKH_CFG_DEFAULT
);

  localparam int AGENTS = CFG.agents;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic [AGENTS-1:0]  agt_req_valid;
  bk_home_req_flit_t  agt_req        [AGENTS];
  logic [AGENTS-1:0]  agt_req_ready;
  logic [AGENTS-1:0]  agt_rsp_valid;
  bk_home_rsp_flit_t  agt_rsp        [AGENTS];
  logic [AGENTS-1:0]  agt_rsp_ready;
  logic [AGENTS-1:0]  agt_snp_valid;
  bk_home_snp_t       agt_snp        [AGENTS];
  logic [AGENTS-1:0]  agt_snp_ready;
  logic [AGENTS-1:0]  agt_srsp_valid;
  bk_home_srsp_flit_t agt_srsp       [AGENTS];
  logic [AGENTS-1:0]  agt_srsp_ready;

  logic            axi_ar_valid;
  bk_home_axi_ax_t axi_ar;
  logic            axi_ar_ready;
  logic            axi_r_valid;
  bk_home_axi_r_t  axi_r;
  logic            axi_r_ready;
  logic            axi_aw_valid;
  bk_home_axi_ax_t axi_aw;
  logic            axi_aw_ready;
  logic            axi_w_valid;
  bk_home_axi_w_t  axi_w;
  logic            axi_w_ready;
  logic            axi_b_valid;
  bk_home_axi_b_t  axi_b;
  logic            axi_b_ready;

  logic        apb_psel;
  logic        apb_penable;
  logic        apb_pwrite;
  logic [11:0] apb_paddr;
  logic [31:0] apb_pwdata;
  logic [3:0]  apb_pstrb;
  logic [2:0]  apb_pprot;
  logic [31:0] apb_prdata;
  logic        apb_pready;
  logic        apb_pslverr;
  logic        irq;

  bk_home #(
      .CFG(CFG)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .agt_req_valid(agt_req_valid),
      .agt_req(agt_req),
      .agt_req_ready(agt_req_ready),
      .agt_rsp_valid(agt_rsp_valid),
      .agt_rsp(agt_rsp),
      .agt_rsp_ready(agt_rsp_ready),
      .agt_snp_valid(agt_snp_valid),
      .agt_snp(agt_snp),
      .agt_snp_ready(agt_snp_ready),
      .agt_srsp_valid(agt_srsp_valid),
      .agt_srsp(agt_srsp),
      .agt_srsp_ready(agt_srsp_ready),
      .axi_ar_valid(axi_ar_valid),
      .axi_ar(axi_ar),
      .axi_ar_ready(axi_ar_ready),
      .axi_r_valid(axi_r_valid),
      .axi_r(axi_r),
      .axi_r_ready(axi_r_ready),
      .axi_aw_valid(axi_aw_valid),
      .axi_aw(axi_aw),
      .axi_aw_ready(axi_aw_ready),
      .axi_w_valid(axi_w_valid),
      .axi_w(axi_w),
      .axi_w_ready(axi_w_ready),
      .axi_b_valid(axi_b_valid),
      .axi_b(axi_b),
      .axi_b_ready(axi_b_ready),
      .apb_psel(apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite(apb_pwrite),
      .apb_paddr(apb_paddr),
      .apb_pwdata(apb_pwdata),
      .apb_pstrb(apb_pstrb),
      .apb_pprot(apb_pprot),
      .apb_prdata(apb_prdata),
      .apb_pready(apb_pready),
      .apb_pslverr(apb_pslverr),
      .irq(irq)
  );

  for (genvar a = 0; a < AGENTS; a++) begin : agents
    bk_home_tb_agent #(
        .AGENT (a),
        .SNOOPS(CFG.snoops)
    ) agent (
        .clk(clk),
        .rst_n(rst_n),
        .req_valid(agt_req_valid[a]),
        .req(agt_req[a]),
        .req_ready(agt_req_ready[a]),
        .rsp_valid(agt_rsp_valid[a]),
        .rsp(agt_rsp[a]),
        .rsp_ready(agt_rsp_ready[a]),
        .snp_valid(agt_snp_valid[a]),
        .snp(agt_snp[a]),
        .snp_ready(agt_snp_ready[a]),
        .srsp_valid(agt_srsp_valid[a]),
        .srsp(agt_srsp[a]),
        .srsp_ready(agt_srsp_ready[a])
    );

    // the home holds every message it offers until it is taken; Verilator takes $stable of a
    // plain signal only, not of an element of an unpacked array
    bk_home_rsp_flit_t rsp_seen;
    bk_home_snp_t snp_seen;
    assign rsp_seen = agt_rsp[a];
    assign snp_seen = agt_snp[a];

    assert property (@(posedge clk) disable iff (!rst_n)
        agt_rsp_valid[a] && !agt_rsp_ready[a] |=> agt_rsp_valid[a] && $stable(rsp_seen));
    assert property (@(posedge clk) disable iff (!rst_n)
        agt_snp_valid[a] && !agt_snp_ready[a] |=> agt_snp_valid[a] && $stable(snp_seen));
    assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(agt_rsp_valid[a]));
    assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(agt_snp_valid[a]));
    assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(agt_req_ready[a]));
    assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(agt_srsp_ready[a]));
  end

  bk_home_tb_mem memory (
      .clk(clk),
      .rst_n(rst_n),
      .ar_valid(axi_ar_valid),
      .ar(axi_ar),
      .ar_ready(axi_ar_ready),
      .r_valid(axi_r_valid),
      .r(axi_r),
      .r_ready(axi_r_ready),
      .aw_valid(axi_aw_valid),
      .aw(axi_aw),
      .aw_ready(axi_aw_ready),
      .w_valid(axi_w_valid),
      .w(axi_w),
      .w_ready(axi_w_ready),
      .b_valid(axi_b_valid),
      .b(axi_b),
      .b_ready(axi_b_ready)
  );

  assert property (@(posedge clk) disable iff (!rst_n)
      axi_ar_valid && !axi_ar_ready |=> axi_ar_valid && $stable(axi_ar));
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_aw_valid && !axi_aw_ready |=> axi_aw_valid && $stable(axi_aw));
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_w_valid && !axi_w_ready |=> axi_w_valid && $stable(axi_w));
  assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown({axi_ar_valid, axi_aw_valid, axi_w_valid, axi_r_ready, axi_b_ready, irq}));

  bk_home_tb_apb apb (
      .clk(clk),
      .psel(apb_psel),
      .penable(apb_penable),
      .pwrite(apb_pwrite),
      .paddr(apb_paddr),
      .pwdata(apb_pwdata),
      .pstrb(apb_pstrb),
      .pprot(apb_pprot),
      .prdata(apb_prdata),
      .pready(apb_pready),
      .pslverr(apb_pslverr)
  );

  // the count moves between edges, so every process sees one value at a rising edge
  always @(negedge clk) begin
    cycle = cycle + 1;
    bkh_ref_time(cycle);
  end

  `include "bk_home_tb_tests.svh"
  `include "bk_home_tb_cases.svh"
  `include "bk_home_tb_tests_order.svh"
  `include "bk_home_tb_tests_slots.svh"
  `include "bk_home_tb_tests_flow.svh"
  `include "bk_home_tb_tests_held.svh"
  `include "bk_home_tb_tests_stress.svh"
  `include "bk_home_tb_tests_pipe.svh"
  `include "bk_home_tb_tests_small.svh"
  `include "bk_home_tb_tests_malformed.svh"
  `include "bk_home_tb_tests_room.svh"
  `include "bk_home_tb_tests_txn.svh"

endmodule
