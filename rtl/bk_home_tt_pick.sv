module bk_home_tt_pick #(
    parameter int unsigned N = 256,
    parameter int unsigned INDEX_W = $clog2(N)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic [      N-1:0] req,
    input  logic               take,
    output logic               valid,
    output logic [INDEX_W-1:0] index
);

  logic [N-1:0] grant;

  bk_rr_arb #(
      .N(N)
  ) u_arb (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (req),
      .grant(grant),
      .take (take)
  );

  assign valid = req != '0;

  always_comb begin
    index = '0;
    for (int i = 0; i < N; i++) begin
      index = index | (grant[i] ? INDEX_W'(i) : '0);
    end
  end

`ifndef SYNTHESIS
  a_take_valid :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> valid);
`endif

endmodule
