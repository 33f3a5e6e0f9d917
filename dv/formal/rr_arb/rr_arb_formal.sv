module rr_arb_formal (
    input logic       clk,
    input logic       rst_n,
    input logic [2:0] req3,
    input logic [3:0] req4,
    input logic [7:0] req8,
    input logic [2:0] take
);

  logic first = 1'b1;

  always_ff @(posedge clk) first <= 1'b0;

  always_comb begin
    if (first) assume (!rst_n);
  end

  rr_arb_fair #(.N(3)) u_three (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (req3),
      .take (take[0])
  );

  rr_arb_fair #(.N(4)) u_four (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (req4),
      .take (take[1])
  );

  rr_arb_fair #(.N(8)) u_eight (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (req8),
      .take (take[2])
  );

endmodule

// A requester that keeps its request up is granted within N taken grants, so it sees at most N - 1 taken
// grants of others while it waits.
module rr_arb_fair #(
    parameter int unsigned N = 4
) (
    input logic         clk,
    input logic         rst_n,
    input logic [N-1:0] req,
    input logic         take
);

  localparam int unsigned COUNT_W = $clog2(N) + 1;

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

  logic [COUNT_W-1:0] passed_q[N];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < N; i++) passed_q[i] <= '0;
    end else begin
      for (int i = 0; i < N; i++) begin
        if (!req[i] || (take && grant[i])) begin
          passed_q[i] <= '0;
        end else if (take && (|grant)) begin
          passed_q[i] <= passed_q[i] + COUNT_W'(1);
        end
      end
    end
  end

  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & (grant - N'(1))) == '0);
  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~req) == '0);
  a_grant_when_req :
  assert property (@(posedge clk) disable iff (!rst_n) (req == '0) || (grant != '0));

  for (genvar i = 0; i < N; i++) begin : g_fair
    a_fair :
    assert property (@(posedge clk) disable iff (!rst_n) passed_q[i] <= COUNT_W'(N - 1));
  end

endmodule
