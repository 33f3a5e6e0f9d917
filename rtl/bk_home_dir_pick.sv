module bk_home_dir_pick
  import bk_home_pkg::*;
#(
    parameter bk_home_cfg_t CFG = BKH_CFG_DEFAULT
) (
    input logic clk,
    input logic rst_n,

    // sources in priority order
    input  logic                      snpres_valid,
    output logic                      snpres_ready,
    input  bkh_op_t                   snpres,
    input  logic                      wake_valid,
    output logic                      wake_ready,
    input  bkh_op_t                   wake,
    input  logic     [CFG.agents-1:0] wb_valid,
    output logic     [CFG.agents-1:0] wb_ready,
    input  bkh_wb_t                   wb          [CFG.agents],
    input  logic     [CFG.agents-1:0] new_valid,
    output logic     [CFG.agents-1:0] new_ready,
    input  bkh_req_t                  new_req     [CFG.agents],

    // what may be picked this cycle
    input logic       enable,
    input logic       enable_wb,
    input logic       enable_new,
    input logic       bank_busy,
    input logic [1:0] busy_bank,

    output logic    pick_valid,
    output bkh_op_t pick_op
);

  localparam int unsigned AGENTS = CFG.agents;

  logic    [AGENTS-1:0] wb_open;
  logic    [AGENTS-1:0] new_open;
  logic    [AGENTS-1:0] wb_grant;
  logic    [AGENTS-1:0] new_grant;
  logic                 snpres_open;
  logic                 wake_open;
  logic                 take_snpres;
  logic                 take_wake;
  logic                 take_wb;
  logic                 take_new;
  bkh_op_t              wb_op;
  bkh_op_t              new_op;

  function automatic logic bank_free(input logic [1:0] line_bank, input logic busy,
                                     input logic [1:0] bank);
    return !busy || line_bank != bank;
  endfunction

  // candidates whose filter bank is not written this cycle
  assign snpres_open = enable && snpres_valid && bank_free(
      snpres.snp.line[1:0], bank_busy, busy_bank
  );
  assign wake_open = enable && wake_valid && bank_free(wake.req.line[1:0], bank_busy, busy_bank);

  always_comb begin
    for (int a = 0; a < AGENTS; a++) begin
      wb_open[a] = enable && enable_wb && wb_valid[a] &&
          bank_free(wb[a].line[1:0], bank_busy, busy_bank);
      new_open[a] = enable && enable_new && new_valid[a] &&
          bank_free(new_req[a].line[1:0], bank_busy, busy_bank);
    end
  end

  // one class at a time, round-robin over agents inside a class
  assign take_snpres = snpres_open;
  assign take_wake = !take_snpres && wake_open;
  assign take_wb = !take_snpres && !take_wake && (|wb_open);
  assign take_new = !take_snpres && !take_wake && !take_wb && (|new_open);

  bk_rr_arb #(
      .N(AGENTS)
  ) u_wb_arb (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (wb_open),
      .grant(wb_grant),
      .take (take_wb)
  );

  bk_rr_arb #(
      .N(AGENTS)
  ) u_new_arb (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (new_open),
      .grant(new_grant),
      .take (take_new)
  );

  always_comb begin
    wb_op = '0;
    new_op = '0;
    wb_op.kind = BKH_OP_WB;
    new_op.kind = BKH_OP_REQ;
    for (int a = 0; a < AGENTS; a++) begin
      if (wb_grant[a]) begin
        wb_op.wb = wb[a];
      end
      if (new_grant[a]) begin
        new_op.req = new_req[a];
      end
    end
  end

  assign snpres_ready = take_snpres;
  assign wake_ready = take_wake;
  assign wb_ready = take_wb ? wb_grant : '0;
  assign new_ready = take_new ? new_grant : '0;

  assign pick_valid = take_snpres || take_wake || take_wb || take_new;

  always_comb begin
    if (take_snpres) begin
      pick_op = snpres;
    end else if (take_wake) begin
      pick_op = wake;
    end else if (take_wb) begin
      pick_op = wb_op;
    end else begin
      pick_op = new_op;
    end
  end

`ifndef SYNTHESIS
  logic [1:0] pick_bank;
  assign pick_bank = pick_op.kind == BKH_OP_WB ? pick_op.wb.line[1:0] :
      (pick_op.kind == BKH_OP_SNPRES ? pick_op.snp.line[1:0] : pick_op.req.line[1:0]);

  a_one_pick :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {snpres_ready, wake_ready, |wb_ready, |new_ready}
  ) && $onehot0(
      wb_ready
  ) && $onehot0(
      new_ready
  ));
  a_no_pick_into_written_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick_valid && bank_busy |-> pick_bank != busy_bank);
  a_snpres_kind :
  assert property (@(posedge clk) disable iff (!rst_n) snpres_valid |-> snpres.kind == BKH_OP_SNPRES);
  a_wake_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      wake_valid |-> wake.kind == BKH_OP_REQ && wake.woken);
  a_snpres_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      snpres_valid && !snpres_ready |=> snpres_valid && $stable(
      snpres
  ));
  a_wake_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      wake_valid && !wake_ready |=> wake_valid && $stable(
      wake
  ));
  // a request or write-back that was not taken is offered again unchanged
  for (genvar a = 0; a < AGENTS; a++) begin : g_stable
    bkh_req_t last_req;
    bkh_wb_t  last_wb;
    logic     new_stalled;
    logic     wb_stalled;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        new_stalled <= 1'b0;
        wb_stalled  <= 1'b0;
      end else begin
        new_stalled <= new_valid[a] && !new_ready[a];
        wb_stalled  <= wb_valid[a] && !wb_ready[a];
      end
    end

    always_ff @(posedge clk) begin
      last_req <= new_req[a];
      last_wb  <= wb[a];
    end

    a_new_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        new_stalled |-> new_valid[a] && new_req[a] == last_req);
    a_wb_stable :
    assert property (@(posedge clk) disable iff (!rst_n) wb_stalled |-> wb_valid[a] && wb[a] == last_wb);
  end
`endif

endmodule
