module bk_data_lane
  import bk_pkg::*;
(
    input  logic              clk,
    input  logic       [ 2:0] stage_enable,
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
  localparam logic [ExpW-1:0] ExpMax = '1;
  localparam logic [31:0] QuietNan = 32'h7fc0_0000;

  function automatic logic [ShiftW-1:0] leading_zeros(input logic [ExtW-1:0] value);
    logic [ShiftW-1:0] count;
    count = ShiftW'(ExtW);
    for (int bit_index = 0; bit_index < ExtW; bit_index++) begin
      if (value[bit_index]) count = ShiftW'(ExtW - 1 - bit_index);
    end
    return count;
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

  // byte merge and integer add
  logic        lane_on;
  logic [31:0] merged;
  logic [31:0] int_sum;

  assign lane_on = &strobe;
  assign int_sum = old_value + store_value;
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

  // alignment
  logic [  ExpW-1:0] scale_a;
  logic [  ExpW-1:0] scale_b;
  logic [  SigW-1:0] sig_a;
  logic [  SigW-1:0] sig_b;
  logic [    ExpW:0] exp_diff;
  logic              a_big;
  logic [  ExpW-1:0] distance;
  logic [ShiftW-1:0] shift;
  logic [  SigW-1:0] big_sig;
  logic [  SigW-1:0] small_sig;
  logic [  ExtW-1:0] small_aligned;
  logic [  ExtW-1:0] small_lost;

  assign scale_a = (exp_a == '0) ? ExpW'(1) : exp_a;
  assign scale_b = (exp_b == '0) ? ExpW'(1) : exp_b;
  assign sig_a = {exp_a != '0, frac_a};
  assign sig_b = {exp_b != '0, frac_b};
  assign exp_diff = {1'b0, scale_a} - {1'b0, scale_b};
  assign a_big = !exp_diff[ExpW];
  assign distance = a_big ? exp_diff[ExpW-1:0] : ExpW'(0) - exp_diff[ExpW-1:0];
  assign shift = (distance > ExpW'(ExtW)) ? ShiftW'(ExtW) : distance[ShiftW-1:0];
  assign big_sig = a_big ? sig_a : sig_b;
  assign small_sig = a_big ? sig_b : sig_a;
  assign {small_aligned, small_lost} = {small_sig, 3'b000, ExtW'(0)} >> shift;

  // stage 1
  logic [31:0] value_1;
  logic fp_1;
  logic sign_big_1;
  logic sign_small_1;
  logic subtract_1;
  logic zero_sign_1;
  logic [ExpW-1:0] exp_big_1;
  logic [ExtW-1:0] big_1;
  logic [ExtW-1:0] small_1;

  always_ff @(posedge clk) begin
    if (stage_enable[0]) begin
      unique case (op)
        BK_OP_WRITE: value_1 <= merged;
        BK_OP_ADD_INT32: value_1 <= lane_on ? int_sum : old_value;
        BK_OP_ADD_FP32: value_1 <= (lane_on && special) ? special_value : old_value;
        default: value_1 <= old_value;
      endcase
      fp_1 <= (op == BK_OP_ADD_FP32) && lane_on && !special;
      sign_big_1 <= a_big ? sign_a : sign_b;
      sign_small_1 <= a_big ? sign_b : sign_a;
      subtract_1 <= sign_a != sign_b;
      zero_sign_1 <= sign_a && sign_b;
      exp_big_1 <= a_big ? scale_a : scale_b;
      big_1 <= {big_sig, 3'b000};
      small_1 <= small_aligned | ExtW'(small_lost != '0);
    end
  end

  // mantissa add
  logic [SumW-1:0] sum;
  logic [SumW-1:0] difference;
  logic [SumW-1:0] reverse_difference;
  logic [SumW-1:0] magnitude;
  logic            sign_result;

  assign sum = {1'b0, big_1} + {1'b0, small_1};
  assign difference = {1'b0, big_1} - {1'b0, small_1};
  assign reverse_difference = {1'b0, small_1} - {1'b0, big_1};

  // a negative difference only occurs with equal exponents, where nothing was shifted out
  always_comb begin
    if (!subtract_1) begin
      magnitude   = sum;
      sign_result = sign_big_1;
    end else if (difference[SumW-1]) begin
      magnitude   = reverse_difference;
      sign_result = sign_small_1;
    end else begin
      magnitude   = difference;
      sign_result = sign_big_1;
    end
    if (magnitude == '0) sign_result = zero_sign_1;
  end

  // stage 2
  logic [31:0] value_2;
  logic fp_2;
  logic sign_2;
  logic [ExpW-1:0] exp_big_2;
  logic [SumW-1:0] magnitude_2;
  logic [ShiftW-1:0] zeros_2;

  always_ff @(posedge clk) begin
    if (stage_enable[1]) begin
      value_2 <= value_1;
      fp_2 <= fp_1;
      sign_2 <= sign_result;
      exp_big_2 <= exp_big_1;
      magnitude_2 <= magnitude;
      zeros_2 <= leading_zeros(magnitude[ExtW-1:0]);
    end
  end

  // normalize
  logic [  ExpW-1:0] shift_limit;
  logic [ShiftW-1:0] left_shift;
  logic [  ExtW-1:0] normalized;
  logic [  SigW-1:0] mantissa;
  logic              guard;
  logic              sticky;
  logic [    ExpW:0] exp_pre;
  logic              overflow;

  assign shift_limit = exp_big_2 - ExpW'(1);
  assign left_shift  = (ExpW'(zeros_2) > shift_limit) ? shift_limit[ShiftW-1:0] : zeros_2;
  assign normalized  = magnitude_2[ExtW-1:0] << left_shift;

  always_comb begin
    if (magnitude_2[SumW-1]) begin
      mantissa = magnitude_2[SumW-1:4];
      guard = magnitude_2[3];
      sticky = magnitude_2[2:0] != '0;
      exp_pre = {1'b0, exp_big_2} + (ExpW + 1)'(1);
    end else begin
      mantissa = normalized[ExtW-1:3];
      guard = normalized[2];
      sticky = normalized[1:0] != '0;
      exp_pre = mantissa[SigW-1] ? {1'b0, exp_big_2 - ExpW'(left_shift)} : '0;
    end
  end

  // round to nearest even
  logic round_up;
  logic [30:0] rounded;
  logic [31:0] fp_result;

  assign overflow  = exp_pre >= (ExpW + 1)'(ExpMax);
  assign round_up  = guard && (sticky || mantissa[0]);

  // the increment can carry from the fraction into the exponent field, which turns the largest subnormal
  // into the smallest normal and the largest finite value into infinity without a separate case
  assign rounded   = {exp_pre[ExpW-1:0], mantissa[FracW-1:0]} + 31'(round_up);
  assign fp_result = overflow ? {sign_2, ExpMax, FracW'(0)} : {sign_2, rounded};

  // stage 3
  always_ff @(posedge clk) begin
    if (stage_enable[2]) begin
      result <= fp_2 ? fp_result : value_2;
    end
  end

endmodule
