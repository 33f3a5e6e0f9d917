module bk_data_lane
  import bk_pkg::*;
(
    input  logic              clk,
    input  logic       [ 3:0] stage_enable,
    input  bk_eng_op_e        op,
    input  logic       [ 3:0] strobe,
    input  logic       [31:0] old_value,
    input  logic       [31:0] store_value,
    output logic       [31:0] result
);

  localparam int unsigned ExpW = 8;
  localparam int unsigned FracW = 23;
  localparam int unsigned SigW = FracW + 1;
  localparam int unsigned ExtW = SigW + 3;
  localparam int unsigned SumW = ExtW + 1;
  localparam int unsigned ShiftW = 5;
  localparam int unsigned SearchW = 1 << ShiftW;
  localparam logic [ExpW-1:0] ExpMax = '1;
  localparam logic [31:0] QuietNan = 32'h7fc0_0000;

  // leading zeros by a tree of halves
  // An all-zero word counts as 0 here, which only shifts zeros.
  function automatic logic [ShiftW-1:0] leading_zeros(input logic [SearchW-1:0] value);
    logic [ShiftW:0] counts[SearchW];
    for (int bit_index = 0; bit_index < SearchW; bit_index++) begin
      counts[bit_index] = (ShiftW + 1)'(!value[bit_index]);
    end
    for (int level = 0; level < ShiftW; level++) begin
      for (int group = 0; group < (SearchW >> (level + 1)); group++) begin
        logic [ShiftW:0] upper;
        logic [ShiftW:0] lower;
        upper = counts[2*group+1];
        lower = counts[2*group];
        if (!upper[level]) begin
          counts[group] = upper;
        end else if (lower[level]) begin
          counts[group] = (ShiftW + 1)'(1) << (level + 1);
        end else begin
          counts[group] = lower | ((ShiftW + 1)'(1) << level);
        end
      end
    end
    return counts[0][ShiftW-1:0];
  endfunction

  // word sum by a prefix network
  function automatic logic [31:0] prefix_add(input logic [31:0] left, input logic [31:0] right,
                                             input logic carry_in);
    logic [31:0] generate_bits;
    logic [31:0] propagate_bits;
    generate_bits = left & right;
    propagate_bits = left ^ right;
    generate_bits[0] = generate_bits[0] | (propagate_bits[0] & carry_in);
    for (int distance = 1; distance < 32; distance = distance * 2) begin
      for (int position = 31; position >= distance; position--) begin
        generate_bits[position] = generate_bits[position] |
            (propagate_bits[position] & generate_bits[position-distance]);
        propagate_bits[position] = propagate_bits[position] & propagate_bits[position-distance];
      end
    end
    return (left ^ right) ^ {generate_bits[30:0], carry_in};
  endfunction

  // unpack
  logic             sign_a;
  logic             sign_b;
  logic [ ExpW-1:0] exp_a;
  logic [ ExpW-1:0] exp_b;
  logic [FracW-1:0] frac_a;
  logic [FracW-1:0] frac_b;
  logic             nan_a;
  logic             nan_b;
  logic             inf_a;
  logic             inf_b;

  assign {sign_a, exp_a, frac_a} = old_value;
  assign {sign_b, exp_b, frac_b} = store_value;
  assign nan_a = (exp_a == ExpMax) && (frac_a != '0);
  assign nan_b = (exp_b == ExpMax) && (frac_b != '0);
  assign inf_a = (exp_a == ExpMax) && (frac_a == '0);
  assign inf_b = (exp_b == ExpMax) && (frac_b == '0);

  // byte merge
  logic        lane_on;
  logic [31:0] merged;

  assign lane_on = &strobe;
  for (genvar i = 0; i < 4; i++) begin : g_bytes
    assign merged[8*i+:8] = strobe[i] ? store_value[8*i+:8] : old_value[8*i+:8];
  end

  // infinities and nans
  logic        special;
  logic [31:0] special_value;

  assign special = nan_a || nan_b || inf_a || inf_b;
  always_comb begin
    if (nan_a || nan_b || (inf_a && inf_b && (sign_a != sign_b))) begin
      special_value = QuietNan;
    end else if (inf_a) begin
      special_value = {sign_a, ExpMax, FracW'(0)};
    end else begin
      special_value = {sign_b, ExpMax, FracW'(0)};
    end
  end

  // alignment distance
  logic [  ExpW-1:0] scale_a;
  logic [  ExpW-1:0] scale_b;
  logic [    ExpW:0] exp_diff;
  logic [  ExpW-1:0] exp_diff_reverse;
  logic              a_big;
  logic [  ExpW-1:0] distance;
  logic [ShiftW-1:0] shift;
  logic              cancel;

  assign scale_a = (exp_a == '0) ? ExpW'(1) : exp_a;
  assign scale_b = (exp_b == '0) ? ExpW'(1) : exp_b;
  assign exp_diff = {1'b0, scale_a} - {1'b0, scale_b};
  assign exp_diff_reverse = scale_b - scale_a;
  assign a_big = !exp_diff[ExpW];
  assign distance = a_big ? exp_diff[ExpW-1:0] : exp_diff_reverse;
  assign shift = (distance > ExpW'(ExtW)) ? ShiftW'(ExtW) : distance[ShiftW-1:0];

  // an exact cancellation gives +0, and (-0) + (-0) keeps its sign
  assign cancel = (sign_a != sign_b) && (old_value[30:0] == store_value[30:0]);

  // stage 1
  logic [      31:0] value_1;
  logic [      31:0] store_1;
  logic              int_1;
  logic              fp_1;
  logic              sign_big_1;
  logic              sign_small_1;
  logic              subtract_1;
  logic [  ExpW-1:0] exp_1;
  logic [  SigW-1:0] big_1;
  logic [  SigW-1:0] small_1;
  logic [ShiftW-1:0] shift_1;

  always_ff @(posedge clk) begin
    if (stage_enable[0]) begin
      unique case (op)
        BK_OP_WRITE: value_1 <= merged;
        BK_OP_ADD_FP32: value_1 <= (lane_on && special) ? special_value : old_value;
        default: value_1 <= old_value;
      endcase
      store_1 <= store_value;
      int_1 <= (op == BK_OP_ADD_INT32) && lane_on;
      fp_1 <= (op == BK_OP_ADD_FP32) && lane_on && !special;
      sign_big_1 <= (a_big ? sign_a : sign_b) && !cancel;
      sign_small_1 <= (a_big ? sign_b : sign_a) && !cancel;
      subtract_1 <= sign_a != sign_b;
      exp_1 <= a_big ? scale_a : scale_b;
      big_1 <= a_big ? {exp_a != '0, frac_a} : {exp_b != '0, frac_b};
      small_1 <= a_big ? {exp_b != '0, frac_b} : {exp_a != '0, frac_a};
      shift_1 <= shift;
    end
  end

  // integer add
  logic [31:0] int_sum;

  assign int_sum = prefix_add(value_1, store_1, 1'b0);

  // alignment, with the bits shifted out kept as a sticky bit
  logic [ExtW-1:0] small_aligned;
  logic [SigW-1:0] lost;
  logic [ExtW-1:0] small_ext;

  assign small_aligned = {small_1, 3'b000} >> shift_1;
  for (genvar i = 0; i < SigW; i++) begin : g_lost
    assign lost[i] = small_1[i] && (ShiftW'(i + 3) < shift_1);
  end
  assign small_ext = small_aligned | ExtW'(lost != '0);

  // mantissa add or subtract
  logic [SumW-1:0] big_ext;
  logic [SumW-1:0] addend;
  // the adder is a word wide, and the bits above the sum are not read
  /* verilator lint_off UNUSEDSIGNAL */
  logic [    31:0] sum_word;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [SumW-1:0] sum;
  logic [SigW-1:0] reverse_difference;
  logic            negative;
  logic [SumW-1:0] magnitude;

  assign big_ext = {1'b0, big_1, 3'b000};
  assign addend = subtract_1 ? ~{1'b0, small_ext} : {1'b0, small_ext};
  assign sum_word = prefix_add(32'(big_ext), 32'(addend), subtract_1);
  assign sum = sum_word[SumW-1:0];

  // a negative difference only occurs with equal exponents, where nothing was shifted out
  assign reverse_difference = small_1 - big_1;
  assign negative = subtract_1 && sum[SumW-1];
  assign magnitude = negative ? {1'b0, reverse_difference, 3'b000} : sum;

  // Normalization may shift left by at most the exponent less one, after which the result is subnormal.
  // A marker bit at that position stops the leading-zero count there, so no separate clamp is needed.
  logic [ExpW-1:0] shift_limit;
  logic [ExtW-1:0] limit_marker;

  assign shift_limit = exp_1 - ExpW'(1);
  always_comb begin
    limit_marker = '0;
    for (int position = 0; position < ExtW; position++) begin
      if (shift_limit == ExpW'(ExtW - 1 - position)) limit_marker[position] = 1'b1;
    end
  end

  // stage 2
  logic [    31:0] value_2;
  logic            fp_2;
  logic            sign_2;
  logic [ExpW-1:0] exp_2;
  logic [SumW-1:0] magnitude_2;
  logic [ExtW-1:0] marker_2;

  always_ff @(posedge clk) begin
    if (stage_enable[1]) begin
      if (int_1) begin
        value_2 <= int_sum;
      end else begin
        value_2 <= value_1;
      end
      fp_2 <= fp_1;
      sign_2 <= negative ? sign_small_1 : sign_big_1;
      exp_2 <= exp_1;
      magnitude_2 <= magnitude;
      marker_2 <= limit_marker;
    end
  end

  // normalize
  logic [ShiftW-1:0] zeros;
  logic [  ExtW-1:0] normalized;
  logic [  SigW-1:0] mantissa;
  logic              guard;
  logic              sticky;
  logic [  ExpW-1:0] exp_pre;
  logic              overflow;

  assign zeros = leading_zeros({magnitude_2[ExtW-1:0] | marker_2, (SearchW - ExtW)'(0)});
  assign normalized = magnitude_2[ExtW-1:0] << zeros;

  always_comb begin
    if (magnitude_2[SumW-1]) begin
      mantissa = magnitude_2[SumW-1:4];
      guard = magnitude_2[3];
      sticky = magnitude_2[2:0] != '0;
      exp_pre = exp_2 + ExpW'(1);
    end else begin
      mantissa = normalized[ExtW-1:3];
      guard = normalized[2];
      sticky = normalized[1:0] != '0;
      exp_pre = mantissa[SigW-1] ? exp_2 - ExpW'(zeros) : '0;
    end
  end

  // only a carry out at the largest exponent reaches the infinity code before rounding
  assign overflow = magnitude_2[SumW-1] && (exp_2 == ExpMax - ExpW'(1));

  // stage 3
  logic [     31:0] value_3;
  logic             fp_3;
  logic             sign_3;
  logic             overflow_3;
  logic [ ExpW-1:0] exp_3;
  logic [FracW-1:0] mantissa_3;
  logic             guard_3;
  logic             sticky_3;

  always_ff @(posedge clk) begin
    if (stage_enable[2]) begin
      value_3 <= value_2;
      fp_3 <= fp_2;
      sign_3 <= sign_2;
      overflow_3 <= overflow;
      exp_3 <= exp_pre;
      mantissa_3 <= mantissa[FracW-1:0];
      guard_3 <= guard;
      sticky_3 <= sticky;
    end
  end

  // round to nearest even
  // The increment can carry from the fraction into the exponent field, which turns the largest subnormal
  // into the smallest normal and the largest finite value into infinity without a separate case.
  logic        round_up;
  // a carry out of the exponent field is not read
  /* verilator lint_off UNUSEDSIGNAL */
  logic [31:0] rounded;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [31:0] fp_result;

  assign round_up  = guard_3 && (sticky_3 || mantissa_3[0]);
  assign rounded   = prefix_add({1'b0, exp_3, mantissa_3}, '0, round_up);
  assign fp_result = overflow_3 ? {sign_3, ExpMax, FracW'(0)} : {sign_3, rounded[30:0]};

  // stage 4
  always_ff @(posedge clk) begin
    if (stage_enable[3]) begin
      result <= fp_3 ? fp_result : value_3;
    end
  end

endmodule
