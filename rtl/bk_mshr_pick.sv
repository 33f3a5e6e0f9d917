module bk_mshr_pick #(
    parameter int unsigned N = 128,
    parameter int unsigned INDEX_W = 7
) (
    input logic clk,
    input logic rst_n,

    input  logic [      N-1:0] req,
    output logic               pick_valid,
    output logic [INDEX_W-1:0] pick_index
);

  logic [N-1:0] req_q;
  logic [INDEX_W-1:0] pointer;
  logic [N-1:0] above;
  logic above_valid;
  logic any_valid;
  logic [INDEX_W-1:0] above_index;
  logic [INDEX_W-1:0] any_index;
  logic [INDEX_W-1:0] next_index;

  // lowest set bit as a tree of two-way choices, log2(N) levels deep
  function automatic logic [INDEX_W:0] lowest_set(input logic [N-1:0] bits);
    logic [N-1:0] found;
    logic [N-1:0][INDEX_W-1:0] index;
    for (int k = 0; k < N; k++) begin
      found[k] = bits[k];
      index[k] = '0;
    end
    for (int level = 0; level < INDEX_W; level++) begin
      for (int k = 0; k < (N >> (level + 1)); k++) begin
        logic low_found;
        low_found = found[2*k];
        index[k]  = low_found ? index[2*k] : (index[2*k+1] | (INDEX_W'(1) << level));
        found[k]  = low_found || found[2*k+1];
      end
    end
    return {found[0], index[0]};
  endfunction

  // requests are registered first, so that the search starts from flops
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) req_q <= '0;
    else req_q <= req;
  end

  // lowest request above the last pick, else the lowest of all
  always_comb begin
    for (int i = 0; i < N; i++) above[i] = req_q[i] && (INDEX_W'(i) > pointer);
    above_valid = |above;
    any_valid   = |req_q;
    above_index = lowest_set(above) [INDEX_W-1:0];
    any_index   = lowest_set(req_q) [INDEX_W-1:0];
    next_index  = above_valid ? above_index : any_index;
  end

  // the pick is two cycles old when a consumer sees it, so the consumer checks that it still holds
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pointer    <= INDEX_W'(N - 1);
      pick_valid <= 1'b0;
      pick_index <= '0;
    end else begin
      pick_valid <= any_valid;
      pick_index <= next_index;
      if (any_valid) pointer <= next_index;
    end
  end

endmodule
