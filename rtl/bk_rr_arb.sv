module bk_rr_arb #(
    parameter int unsigned N = 4
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic [N-1:0] req,
    output logic [N-1:0] grant,
    input  logic         take
);

  // requesters at or above the pointer come first
  logic [N-1:0] above;
  logic [N-1:0] req_above;
  logic [N-1:0] candidates;

  assign req_above  = req & above;
  assign candidates = (|req_above) ? req_above : req;
  assign grant      = candidates & (~candidates + N'(1));

  // move the pointer past the granted requester
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      above <= '1;
    end else if (take && (|req)) begin
      above <= ~((grant << 1) - N'(1));
    end
  end

`ifndef SYNTHESIS
  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant));
  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~req) == '0);
  a_grant_when_req :
  assert property (@(posedge clk) disable iff (!rst_n) (|req) |-> (|grant));
  a_inputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({req, take}));

  // a requester that holds its request sees at most N - 1 taken grants of others
  int unsigned passed[N];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < N; i++) passed[i] <= 0;
    end else begin
      for (int i = 0; i < N; i++) begin
        if (!req[i] || (take && grant[i])) passed[i] <= 0;
        else if (take && (|grant)) passed[i] <= passed[i] + 1;
      end
    end
  end

  for (genvar i = 0; i < N; i++) begin : g_fair
    a_fair :
    assert property (@(posedge clk) disable iff (!rst_n) passed[i] <= N - 1);
  end
`endif

endmodule
