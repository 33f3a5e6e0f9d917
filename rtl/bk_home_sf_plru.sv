module bk_home_sf_plru #(
    parameter int unsigned WAYS = 8
) (
    input  logic [WAYS-2:0] bits,
    input  logic [WAYS-1:0] allowed,
    output logic            found,
    output logic [WAYS-1:0] victim
);

  localparam int unsigned WAY_W = $clog2(WAYS);
  localparam int unsigned NODES = 2 * WAYS - 1;

  // node n has children 2n+1 (lower ways) and 2n+2 (upper ways); a set bit steers the victim up
  logic [NODES-1:0] reachable;
  logic [ WAYS-2:0] go_up;

  // allowed ways below each node
  always_comb begin
    reachable = '0;
    for (int w = 0; w < WAYS; w++) begin
      reachable[WAYS-1+w] = allowed[w];
    end
    for (int n = WAYS - 2; n >= 0; n--) begin
      reachable[n] = reachable[2*n+1] || reachable[2*n+2];
    end
  end

  // follow the bit unless its side has nothing allowed
  always_comb begin
    for (int n = 0; n < WAYS - 1; n++) begin
      go_up[n] = bits[n] ? reachable[2*n+2] : !reachable[2*n+1];
    end
  end

  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      int unsigned node;
      logic        taken;
      node  = 0;
      taken = allowed[w];
      for (int level = WAY_W - 1; level >= 0; level--) begin
        if (go_up[node] != w[level]) begin
          taken = 1'b0;
        end
        node = 2 * node + 1 + int'(w[level]);
      end
      victim[w] = taken;
    end
  end

  assign found = reachable[0];

endmodule
