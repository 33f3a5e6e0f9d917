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
  localparam int unsigned Copies = 4;
  localparam logic [ExpW-1:0] ExpMax = '1;
  localparam logic [31:0] QuietNan = 32'h7fc0_0000;

  function automatic logic [ShiftW-1:0] clamp_shift(input logic [ExpW-1:0] distance);
    return (distance > ExpW'(ExtW)) ? ShiftW'(ExtW) : distance[ShiftW-1:0];
  endfunction

  // one bit of a right shift, so that parts of a shifter can take their own copy of the amount
  function automatic logic shifted_bit(input logic [ExtW-1:0] value,
                                       input logic [ShiftW-1:0] amount,
                                       input logic [ShiftW-1:0] position);
    logic [ExtW-1:0] shifted;
    shifted = value >> amount;
    return shifted[position];
  endfunction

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
  logic [ExpW-1:0] scale_a;
  logic [ExpW-1:0] scale_b;
  logic [  ExpW:0] exp_diff;
  logic [ExpW-1:0] exp_diff_reverse;
  logic            a_big;
  logic            cancel;

  assign scale_a = (exp_a == '0) ? ExpW'(1) : exp_a;
  assign scale_b = (exp_b == '0) ? ExpW'(1) : exp_b;

  bk_data_add #(
      .WIDTH(ExpW + 1)
  ) u_exp_diff (
      .left    ({1'b0, scale_a}),
      .right   (~{1'b0, scale_b}),
      .carry_in(1'b1),
      .sum     (exp_diff)
  );

  bk_data_add #(
      .WIDTH(ExpW)
  ) u_exp_diff_reverse (
      .left    (scale_b),
      .right   (~scale_a),
      .carry_in(1'b1),
      .sum     (exp_diff_reverse)
  );

  assign a_big  = !exp_diff[ExpW];

  // an exact cancellation gives +0, and (-0) + (-0) keeps its sign
  assign cancel = (sign_a != sign_b) && (old_value[30:0] == store_value[30:0]);

  // stage 1
  logic [    31:0] value_1;
  logic [    31:0] store_1;
  logic            int_1;
  logic            fp_1;
  logic            sign_big_1;
  logic            sign_small_1;
  logic [ExpW-1:0] exp_1;
  logic [SigW-1:0] sig_a_1;
  logic [SigW-1:0] sig_b_1;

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
      exp_1 <= a_big ? scale_a : scale_b;
      sig_a_1 <= {exp_a != '0, frac_a};
      sig_b_1 <= {exp_b != '0, frac_b};
    end
  end

  // The swap, shift and add controls each reach every bit of the next stage, so they are held in copies
  // that synthesis keeps apart. Both shift distances are kept, and the next stage picks one.
  logic [Copies-1:0]             a_big_1;
  logic [Copies-1:0]             subtract_1;
  logic [Copies-1:0][ShiftW-1:0] shift_forward_1;
  logic [Copies-1:0][ShiftW-1:0] shift_reverse_1;

  (* keep *)
  always_ff @(posedge clk) begin
    if (stage_enable[0]) begin
      a_big_1 <= {Copies{a_big}};
      subtract_1 <= {Copies{sign_a != sign_b}};
      shift_forward_1 <= {Copies{clamp_shift(exp_diff[ExpW-1:0])}};
      shift_reverse_1 <= {Copies{clamp_shift(exp_diff_reverse)}};
    end
  end

  // integer add
  logic [31:0] int_sum;

  bk_data_add #(
      .WIDTH(32)
  ) u_int_add (
      .left    (value_1),
      .right   (store_1),
      .carry_in(1'b0),
      .sum     (int_sum)
  );

  // swap and align, with the bits shifted out kept as a sticky bit
  logic [Copies-1:0][ShiftW-1:0] shift;
  logic [SigW-1:0] big_sig;
  logic [SigW-1:0] small_sig;
  logic [ExtW-1:0] small_aligned;
  logic [SigW-1:0] lost;
  logic [ExtW-1:0] small_ext;

  for (genvar i = 0; i < SigW; i++) begin : g_swap
    localparam int unsigned Copy = 2 * i / SigW;
    assign big_sig[i]   = a_big_1[Copy] ? sig_a_1[i] : sig_b_1[i];
    assign small_sig[i] = a_big_1[2+Copy] ? sig_b_1[i] : sig_a_1[i];
  end

  for (genvar copy = 0; copy < Copies; copy++) begin : g_shift
    assign shift[copy] = a_big_1[copy] ? shift_forward_1[copy] : shift_reverse_1[copy];
  end

  for (genvar i = 0; i < ExtW; i++) begin : g_align
    localparam int unsigned Copy = 2 * i / ExtW;
    assign small_aligned[i] = shifted_bit({small_sig, 3'b000}, shift[Copy], ShiftW'(i));
  end

  for (genvar i = 0; i < SigW; i++) begin : g_lost
    assign lost[i] = small_sig[i] && (ShiftW'(i + 3) < shift[2+i%2]);
  end
  assign small_ext = small_aligned | ExtW'(lost != '0);

  // mantissa add or subtract
  logic [SumW-1:0] big_ext;
  logic [SumW-1:0] addend;
  logic [SumW-1:0] sum;
  logic            negative;
  logic [SigW-1:0] reverse_difference;

  assign big_ext = {1'b0, big_sig, 3'b000};
  for (genvar i = 0; i < SumW; i++) begin : g_addend
    localparam int unsigned Copy = 2 * i / SumW;
    if (i < ExtW) begin : g_bit
      assign addend[i] = small_ext[i] ^ subtract_1[Copy];
    end else begin : g_top
      assign addend[i] = subtract_1[Copy];
    end
  end

  bk_data_add #(
      .WIDTH(SumW)
  ) u_sum (
      .left    (big_ext),
      .right   (addend),
      .carry_in(subtract_1[2]),
      .sum     (sum)
  );

  // A negative difference only occurs with equal exponents, where the old value is the big one and nothing
  // was shifted out. The next stage takes the reverse difference then.
  assign negative = subtract_1[3] && sum[SumW-1];
  assign reverse_difference = sig_b_1 - sig_a_1;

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
  logic [SumW-1:0] sum_2;
  logic [SigW-1:0] reverse_2;
  logic [ExtW-1:0] marker_2;

  always_ff @(posedge clk) begin
    if (stage_enable[1]) begin
      value_2 <= int_1 ? int_sum : value_1;
      fp_2 <= fp_1;
      sign_2 <= negative ? sign_small_1 : sign_big_1;
      exp_2 <= exp_1;
      sum_2 <= sum;
      reverse_2 <= reverse_difference;
      marker_2 <= limit_marker;
    end
  end

  logic [Copies-1:0] negative_2;

  (* keep *)
  always_ff @(posedge clk) begin
    if (stage_enable[1]) begin
      negative_2 <= {Copies{negative}};
    end
  end

  // magnitude
  logic [SumW-1:0] magnitude;

  for (genvar i = 0; i < SumW; i++) begin : g_magnitude
    localparam int unsigned Copy = Copies * i / SumW;
    if (i >= 3 && i < 3 + SigW) begin : g_bit
      assign magnitude[i] = negative_2[Copy] ? reverse_2[i-3] : sum_2[i];
    end else begin : g_edge
      assign magnitude[i] = !negative_2[Copy] && sum_2[i];
    end
  end

  // normalize
  logic [ShiftW-1:0] zeros;
  logic [  ExtW-1:0] normalized;
  logic [  SigW-1:0] mantissa;
  logic              guard;
  logic              sticky;
  logic              overflow;

  assign zeros = leading_zeros({magnitude[ExtW-1:0] | marker_2, (SearchW - ExtW)'(0)});
  assign normalized = magnitude[ExtW-1:0] << zeros;

  always_comb begin
    if (magnitude[SumW-1]) begin
      mantissa = magnitude[SumW-1:4];
      guard = magnitude[3];
      sticky = magnitude[2:0] != '0;
    end else begin
      mantissa = normalized[ExtW-1:3];
      guard = normalized[2];
      sticky = normalized[1:0] != '0;
    end
  end

  // only a carry out at the largest exponent reaches the infinity code before rounding
  assign overflow = magnitude[SumW-1] && (exp_2 == ExpMax - ExpW'(1));

  // stage 3
  logic [      31:0] value_3;
  logic              fp_3;
  logic              sign_3;
  logic              overflow_3;
  logic              carry_3;
  logic              normal_3;
  logic [  ExpW-1:0] exp_3;
  logic [ShiftW-1:0] zeros_3;
  logic [ FracW-1:0] mantissa_3;
  logic              guard_3;
  logic              sticky_3;

  always_ff @(posedge clk) begin
    if (stage_enable[2]) begin
      value_3 <= value_2;
      fp_3 <= fp_2;
      sign_3 <= sign_2;
      overflow_3 <= overflow;
      carry_3 <= magnitude[SumW-1];
      normal_3 <= mantissa[SigW-1];
      exp_3 <= exp_2;
      zeros_3 <= zeros;
      mantissa_3 <= mantissa[FracW-1:0];
      guard_3 <= guard;
      sticky_3 <= sticky;
    end
  end

  // exponent of the normalized sum, zero for a subnormal one
  logic [ExpW-1:0] exp_pre;

  always_comb begin
    if (carry_3) begin
      exp_pre = exp_3 + ExpW'(1);
    end else if (normal_3) begin
      exp_pre = exp_3 - ExpW'(zeros_3);
    end else begin
      exp_pre = '0;
    end
  end

  // round to nearest even
  // The increment can carry from the fraction into the exponent field, which turns the largest subnormal
  // into the smallest normal and the largest finite value into infinity without a separate case.
  logic        round_up;
  logic [30:0] rounded;
  logic [31:0] fp_result;

  assign round_up = guard_3 && (sticky_3 || mantissa_3[0]);

  bk_data_add #(
      .WIDTH(31)
  ) u_round (
      .left    ({exp_pre, mantissa_3}),
      .right   ('0),
      .carry_in(round_up),
      .sum     (rounded)
  );

  assign fp_result = overflow_3 ? {sign_3, ExpMax, FracW'(0)} : {sign_3, rounded};

  // stage 4
  always_ff @(posedge clk) begin
    if (stage_enable[3]) begin
      result <= fp_3 ? fp_result : value_3;
    end
  end

endmodule
