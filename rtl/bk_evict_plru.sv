module bk_evict_plru
  import bk_pkg::*;
#(
    parameter int unsigned WAYS = 16
) (
    input  logic [          WAYS-2:0] bits,
    input  logic [          WAYS-1:0] allowed,
    output logic                      victim_valid,
    output logic [          WAYS-1:0] victim,
    input  logic [bk_clog2(WAYS)-1:0] access_way,
    output logic [          WAYS-2:0] bits_next
);

  localparam int unsigned WAY_BITS = bk_clog2(WAYS);
  localparam int unsigned NODES = 2 * WAYS - 1;

  // heap order: node n has children 2n+1 (ways below) and 2n+2 (ways above); a bit of 1 points the
  // victim to the upper half
  logic [NODES-1:0] subtree_allowed;
  logic [ WAYS-2:0] direction;

  // allowed ways under each node
  always_comb begin
    subtree_allowed = '0;
    for (int w = 0; w < WAYS; w++) begin
      subtree_allowed[WAYS-1+w] = allowed[w];
    end
    for (int n = WAYS - 2; n >= 0; n--) begin
      subtree_allowed[n] = subtree_allowed[2*n+1] | subtree_allowed[2*n+2];
    end
  end

  // follow the bits unless that side has no allowed way
  always_comb begin
    for (int n = 0; n < WAYS - 1; n++) begin
      direction[n] = bits[n] ? subtree_allowed[2*n+2] : !subtree_allowed[2*n+1];
    end
  end

  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      int unsigned node;
      logic on_path;
      node = 0;
      on_path = allowed[w];
      for (int level = WAY_BITS - 1; level >= 0; level--) begin
        if (direction[node] != w[level]) on_path = 1'b0;
        node = 2 * node + 1 + int'(w[level]);
      end
      victim[w] = on_path;
    end
  end

  assign victim_valid = subtree_allowed[0];

  // point every node on the accessed path away from it
  always_comb begin
    int unsigned node;
    bits_next = bits;
    node = 0;
    for (int level = WAY_BITS - 1; level >= 0; level--) begin
      bits_next[node] = !access_way[level];
      node = 2 * node + 1 + int'(access_way[level]);
    end
  end


endmodule
