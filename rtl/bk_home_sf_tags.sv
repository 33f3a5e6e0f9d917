module bk_home_sf_tags
  import bk_home_pkg::*;
#(
    parameter int unsigned WAYS  = 8,
    parameter int unsigned TAG_W = 8
) (
    input  logic [        WAYS-1:0]            valid,
    input  logic [        WAYS-1:0][TAG_W-1:0] tags,
    input  logic [       TAG_W-1:0]            tag,
    output logic                               hit,
    output logic [        WAYS-1:0]            hit_ways,
    output logic [$clog2(WAYS)-1:0]            hit_way
);

  localparam int unsigned WAY_W = $clog2(WAYS);

  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      hit_ways[w] = valid[w] && (tags[w] == tag);
    end
  end

  assign hit = |hit_ways;

  // encode the hit way
  always_comb begin
    hit_way = '0;
    for (int w = 0; w < WAYS; w++) begin
      if (hit_ways[w]) begin
        hit_way = hit_way | WAY_W'(w);
      end
    end
  end

endmodule
