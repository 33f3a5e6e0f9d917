module bk_data_add #(
    parameter int unsigned WIDTH = 32
) (
    input  logic [WIDTH-1:0] left,
    input  logic [WIDTH-1:0] right,
    input  logic             carry_in,
    output logic [WIDTH-1:0] sum
);

  localparam int unsigned Levels = $clog2(WIDTH);

  // Every level of the carry network is kept. Otherwise synthesis folds it back into a ripple chain that
  // only meets the clock once layout has buffered it.
  (* keep *)logic [WIDTH-1:0] generate_bits [Levels+1];
  (* keep *)logic [WIDTH-1:0] propagate_bits[Levels+1];

  assign propagate_bits[0] = left ^ right;
  assign generate_bits[0]  = (left & right) | WIDTH'(propagate_bits[0][0] & carry_in);

  for (genvar level = 0; level < Levels; level++) begin : g_levels
    localparam int unsigned Distance = 1 << level;
    for (genvar position = 0; position < WIDTH; position++) begin : g_positions
      if (position >= Distance) begin : g_combine
        assign generate_bits[level+1][position] = generate_bits[level][position] |
            (propagate_bits[level][position] & generate_bits[level][position-Distance]);
        assign propagate_bits[level+1][position] = propagate_bits[level][position] &
            propagate_bits[level][position-Distance];
      end else begin : g_pass
        assign generate_bits[level+1][position]  = generate_bits[level][position];
        assign propagate_bits[level+1][position] = propagate_bits[level][position];
      end
    end
  end

  assign sum = propagate_bits[0] ^ {generate_bits[Levels][WIDTH-2:0], carry_in};

endmodule
