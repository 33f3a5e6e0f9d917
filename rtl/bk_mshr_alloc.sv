module bk_mshr_alloc
  import bk_pkg::*;
#(
    parameter int unsigned N = 128,
    parameter int unsigned INDEX_W = 7
) (
    input logic clk,
    input logic rst_n,

    input  logic [       N-1:0] entry_valid,
    input  logic [BK_PIPES-1:0] consume,
    output logic [BK_PIPES-1:0] offer_valid,
    output logic [ INDEX_W-1:0] offer_index[BK_PIPES],
    output logic [BK_PIPES-1:0] avail
);

  // two offers, one per pipe, and two spare candidates found by the search of the cycle before
  logic [BK_PIPES-1:0] spare_valid;
  logic [INDEX_W-1:0] spare_index[BK_PIPES];
  logic favour;

  logic [N-1:0] held;
  logic [N-1:0] searchable;
  logic low_valid;
  logic high_valid;
  logic [INDEX_W-1:0] low_index;
  logic [INDEX_W-1:0] high_index;

  always_comb begin
    held = '0;
    for (int p = 0; p < BK_PIPES; p++) begin
      if (offer_valid[p]) held[offer_index[p]] = 1'b1;
      if (spare_valid[p]) held[spare_index[p]] = 1'b1;
    end
    searchable = ~entry_valid & ~held;
  end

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

  // search from both ends
  logic [N-1:0] reversed;

  always_comb begin
    for (int i = 0; i < N; i++) reversed[i] = searchable[N-1-i];
    {low_valid, low_index} = lowest_set(searchable);
    {high_valid, high_index} = lowest_set(reversed);
    high_index = INDEX_W'(N - 1) - high_index;
  end

  // refill the offers from the spares, the favoured pipe first
  logic [BK_PIPES-1:0] keep;
  logic [BK_PIPES-1:0] offer_valid_next;
  logic [ INDEX_W-1:0] offer_index_next [BK_PIPES];
  logic [BK_PIPES-1:0] spare_used;
  logic [BK_PIPES-1:0] spare_valid_next;
  logic [ INDEX_W-1:0] spare_index_next [BK_PIPES];

  always_comb begin
    spare_used = '0;
    for (int p = 0; p < BK_PIPES; p++) begin
      keep[p] = offer_valid[p] && !consume[p];
      offer_valid_next[p] = keep[p];
      offer_index_next[p] = offer_index[p];
    end
    for (int k = 0; k < BK_PIPES; k++) begin
      logic p;
      p = (k == 0) ? favour : !favour;
      if (!keep[p]) begin
        if (spare_valid[0] && !spare_used[0]) begin
          offer_valid_next[p] = 1'b1;
          offer_index_next[p] = spare_index[0];
          spare_used[0] = 1'b1;
        end else if (spare_valid[1] && !spare_used[1]) begin
          offer_valid_next[p] = 1'b1;
          offer_index_next[p] = spare_index[1];
          spare_used[1] = 1'b1;
        end
      end
    end

    // leftover spares first, then the search results
    spare_valid_next = '0;
    spare_index_next[0] = low_index;
    spare_index_next[1] = high_index;
    if (spare_valid[0] && !spare_used[0]) begin
      spare_valid_next[0] = 1'b1;
      spare_index_next[0] = spare_index[0];
    end else if (spare_valid[1] && !spare_used[1]) begin
      spare_valid_next[0] = 1'b1;
      spare_index_next[0] = spare_index[1];
    end
    if (spare_valid_next[0]) begin
      if (spare_valid[1] && !spare_used[1] && spare_index_next[0] != spare_index[1]) begin
        spare_valid_next[1] = 1'b1;
        spare_index_next[1] = spare_index[1];
      end else begin
        spare_valid_next[1] = low_valid;
        spare_index_next[1] = low_index;
      end
    end else begin
      spare_valid_next[0] = low_valid;
      spare_index_next[0] = low_index;
      spare_valid_next[1] = high_valid && (high_index != low_index);
      spare_index_next[1] = high_index;
    end
  end

  // a pipe that sees avail high in cycle k may allocate in k+1, so avail for k+1 assumes that every pipe
  // with avail high now takes its offer in k+1 and asks whether the spares of k+1 refill it
  logic [BK_PIPES-1:0] worst_keep;
  logic [BK_PIPES-1:0] avail_next;

  always_comb begin
    int unsigned left;
    left = 32'(spare_valid_next[0]) + 32'(spare_valid_next[1]);
    avail_next = '0;
    for (int p = 0; p < BK_PIPES; p++) begin
      worst_keep[p] = offer_valid_next[p] && !avail[p];
    end
    for (int k = 0; k < BK_PIPES; k++) begin
      logic p;
      p = (k == 0) ? !favour : favour;
      if (worst_keep[p]) begin
        avail_next[p] = 1'b1;
      end else if (left != 0) begin
        avail_next[p] = 1'b1;
        left = left - 1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_valid <= '0;
      spare_valid <= '0;
      avail       <= '0;
      favour      <= 1'b0;
      for (int p = 0; p < BK_PIPES; p++) begin
        offer_index[p] <= '0;
        spare_index[p] <= '0;
      end
    end else begin
      offer_valid <= offer_valid_next;
      spare_valid <= spare_valid_next;
      avail       <= avail_next;
      favour      <= !favour;
      for (int p = 0; p < BK_PIPES; p++) begin
        offer_index[p] <= offer_index_next[p];
        spare_index[p] <= spare_index_next[p];
      end
    end
  end

`ifndef SYNTHESIS
  for (genvar p = 0; p < BK_PIPES; p++) begin : g_check
    a_consume_offered :
    assert property (@(posedge clk) disable iff (!rst_n) consume[p] |-> offer_valid[p]);
    a_avail_kept :
    assert property (@(posedge clk) disable iff (!rst_n) avail[p] |=> offer_valid[p]);
    a_offer_free :
    assert property (@(posedge clk) disable iff (!rst_n) offer_valid[p] |-> !entry_valid[offer_index[p]]);
  end
  a_offers_differ :
  assert property (@(posedge clk) disable iff (!rst_n) &offer_valid |-> offer_index[0] != offer_index[1]);
`endif

endmodule
