module bk_home_sf_touch #(
    parameter int unsigned WAYS = 8
) (
    input  logic [        WAYS-2:0] bits,
    input  logic [$clog2(WAYS)-1:0] way,
    output logic [        WAYS-2:0] bits_next
);

  localparam int unsigned WAY_W = $clog2(WAYS);

  // turn every node on the path of the used way away from it
  always_comb begin
    int unsigned node;
    bits_next = bits;
    node = 0;
    for (int level = WAY_W - 1; level >= 0; level--) begin
      bits_next[node] = !way[level];
      node = 2 * node + 1 + int'(way[level]);
    end
  end

endmodule
