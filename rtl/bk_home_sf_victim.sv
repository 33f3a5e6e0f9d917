module bk_home_sf_victim #(
    parameter int unsigned WAYS = 8
) (
    input  logic [        WAYS-1:0] valid,
    input  logic [        WAYS-1:0] empty,
    input  logic [        WAYS-1:0] open,
    input  logic [        WAYS-2:0] plru,
    output logic                    found,
    output logic                    replace,
    output logic [$clog2(WAYS)-1:0] way
);

  localparam int unsigned WAY_W = $clog2(WAYS);

  logic [WAYS-1:0] free_ways;
  logic [WAYS-1:0] first_free;
  logic [WAYS-1:0] lru_ways;
  logic            lru_found;
  logic [WAYS-1:0] chosen;

  logic [WAYS-1:0] closed;
  logic [WAYS-1:0] closed_empty;
  logic [WAYS-1:0] allowed;

  // an empty line goes without a back-invalidation, so it is taken before a held one
  assign closed = valid & ~open;
  assign closed_empty = closed & empty;
  assign allowed = (|closed_empty) ? closed_empty : closed;

  assign free_ways = ~valid;
  assign first_free = free_ways & (~free_ways + WAYS'(1));

  // least recently used line with no open entry
  bk_home_sf_plru #(
      .WAYS(WAYS)
  ) u_plru (
      .bits   (plru),
      .allowed(allowed),
      .found  (lru_found),
      .victim (lru_ways)
  );

  assign found   = (|free_ways) || lru_found;
  assign replace = !(|free_ways) && lru_found;
  assign chosen  = (|free_ways) ? first_free : lru_ways;

  always_comb begin
    way = '0;
    for (int w = 0; w < WAYS; w++) begin
      if (chosen[w]) begin
        way = way | WAY_W'(w);
      end
    end
  end

`ifndef SYNTHESIS
  always_comb begin
    a_one_victim : assert final ($isunknown(chosen) || $onehot0(chosen));
    a_victim_closed :
    assert final ($isunknown({replace, chosen, open}) || !replace || (chosen & open) == '0);
  end
`endif

endmodule
