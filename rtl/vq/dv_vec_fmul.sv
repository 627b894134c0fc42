// FP32 multiply, four stages

module dv_vec_fmul
  import dv_pkg::*;
  import dv_vq_pkg::*;
(
    input  logic             clk,
    input  logic             advance,
    input  logic             fmul_en_m0,
    input  logic      [31:0] fmul_a_m0,
    input  logic             fmul_b_sign_m0,
    input  logic      [ 7:0] fmul_b_exp_m0,
    input  logic      [23:0] fmul_b_sig_m0,
    input  logic             fmul_b_nan_m0,
    input  logic             fmul_b_inf_m0,
    output logic      [31:0] fmul_result_m4,
    output dv_flags_t        fmul_flags_m4
);

  localparam int unsigned SIG_W = 24;
  localparam int unsigned PROD_W = 2 * SIG_W;
  localparam int unsigned RIGHT_MAX = 49;

  typedef enum logic [1:0] {
    CLASS_FINITE = 2'd0,
    CLASS_ZERO   = 2'd1,
    CLASS_INF    = 2'd2,
    CLASS_NAN    = 2'd3
  } dv_fp_class_e;

  // Count leading zeros of a significand, 24 when it is zero
  function automatic logic [4:0] lead_zeros(logic [23:0] value);
    logic [31:0] word;
    logic [ 4:0] count;
    word = {value, 8'hFF};
    count[4] = (word[31:16] == '0);
    word = count[4] ? {word[15:0], 16'h0} : word;
    count[3] = (word[31:24] == '0);
    word = count[3] ? {word[23:0], 8'h0} : word;
    count[2] = (word[31:28] == '0);
    word = count[2] ? {word[27:0], 4'h0} : word;
    count[1] = (word[31:30] == '0);
    word = count[1] ? {word[29:0], 2'h0} : word;
    count[0] = !word[31];
    return count;
  endfunction

  // Operand fields
  logic                      a_sign;
  logic         [       7:0] a_exp_field;
  logic         [       7:0] a_exp;
  logic         [      23:0] a_sig;
  logic                      a_nan;
  logic                      a_inf;
  logic                      a_zero;
  logic                      b_zero;
  dv_fp_class_e              class_m0;
  logic         [       5:0] lead_sum;
  logic signed  [       9:0] room;
  logic                      norm_m0;
  logic         [       5:0] left_m0;
  logic         [       5:0] right_m0;
  logic         [       8:0] exp_m0;
  logic         [PROD_W-1:0] rows           [SIG_W];
  logic         [PROD_W-1:0] rows_sum;
  logic         [PROD_W-1:0] rows_carry;

  logic                      en_m1;
  logic         [      31:0] pass_m1;
  dv_fp_class_e              class_m1;
  logic                      sign_m1;
  logic         [PROD_W-1:0] sum_m1;
  logic         [PROD_W-1:0] carry_m1;
  logic                      norm_m1;
  logic                      shift_right_m1;
  logic         [       5:0] left_m1;
  logic         [       5:0] right_m1;
  logic         [       8:0] exp_m1;

  logic         [      47:0] prod;

  logic                      en_m2;
  logic         [      31:0] pass_m2;
  dv_fp_class_e              class_m2;
  logic                      sign_m2;
  logic         [      47:0] prod_m2;
  logic                      norm_m2;
  logic                      shift_right_m2;
  logic         [       5:0] left_m2;
  logic         [       5:0] right_m2;
  logic         [       8:0] exp_m2;

  logic         [      47:0] prod_left;
  logic         [      96:0] prod_right;
  logic         [      47:0] frame;
  logic                      extra;
  logic         [      47:0] fixed;

  logic                      en_m3;
  logic         [      31:0] pass_m3;
  dv_fp_class_e              class_m3;
  logic                      sign_m3;
  logic                      tiny_m3;
  logic         [      23:0] mant_m3;
  logic                      guard_m3;
  logic                      sticky_m3;
  logic         [       8:0] exp_field_m3;

  logic                      round_up;
  logic         [      31:0] packed_sum;
  logic                      ovf;
  logic         [      31:0] result;
  dv_flags_t                 flags;

  assign a_sign      = fmul_a_m0[31];
  assign a_exp_field = fmul_a_m0[30:23];
  assign a_exp       = (a_exp_field == '0) ? 8'd1 : a_exp_field;
  assign a_sig       = {(a_exp_field != '0), fmul_a_m0[22:0]};
  assign a_nan       = (a_exp_field == 8'hFF) && (fmul_a_m0[22:0] != '0);
  assign a_inf       = (a_exp_field == 8'hFF) && (fmul_a_m0[22:0] == '0);
  assign a_zero      = (fmul_a_m0[30:0] == '0);
  assign b_zero      = (fmul_b_sig_m0 == '0);

  // Classify the product
  always_comb begin
    if (a_nan || fmul_b_nan_m0 || (a_inf && b_zero) || (a_zero && fmul_b_inf_m0)) begin
      class_m0 = CLASS_NAN;
    end else if (a_inf || fmul_b_inf_m0) begin
      class_m0 = CLASS_INF;
    end else if (a_zero || b_zero) begin
      class_m0 = CLASS_ZERO;
    end else begin
      class_m0 = CLASS_FINITE;
    end
  end

  // Plan the shift beside the multiply. The product moves left by the leading zeros of both
  // significands, or by less where the exponent reaches the subnormal range, and right where
  // even the product of the leading ones is subnormal. One more bit of normalization is left
  // to the end of the shift stage.
  assign lead_sum = 6'(lead_zeros(a_sig)) + 6'(lead_zeros(fmul_b_sig_m0));
  assign room = signed'({2'b00, a_exp}) + signed'({2'b00, fmul_b_exp_m0}) - 10'sd127;
  assign norm_m0 = (signed'({4'b0000, lead_sum}) < room);

  always_comb begin
    left_m0  = '0;
    right_m0 = '0;
    exp_m0   = '0;
    if (norm_m0) begin
      left_m0 = lead_sum;
      exp_m0  = 9'(room - signed'({4'b0000, lead_sum}));
    end else if (room >= 0) begin
      left_m0 = room[5:0];
    end else if (room < -10'sd48) begin
      right_m0 = 6'(RIGHT_MAX);
    end else begin
      right_m0 = 6'(-room);
    end
  end

  // Reduce the partial products to a sum and a carry row. The tree has no carry chain, so the
  // stage stays short although every operand bit drives a full row.
  always_comb begin
    for (int row = 0; row < SIG_W; row++) begin
      rows[row] = fmul_b_sig_m0[row] ? (PROD_W'(a_sig) << row) : '0;
    end
  end

  dv_vec_csa #(
      .ROWS (SIG_W),
      .WIDTH(PROD_W)
  ) u_csa (
      .csa_rows (rows),
      .csa_sum  (rows_sum),
      .csa_carry(rows_carry)
  );

  always_ff @(posedge clk) begin
    if (advance) begin
      en_m1          <= fmul_en_m0;
      pass_m1        <= fmul_a_m0;
      class_m1       <= class_m0;
      sign_m1        <= a_sign ^ fmul_b_sign_m0;
      sum_m1         <= rows_sum;
      carry_m1       <= rows_carry;
      norm_m1        <= norm_m0;
      shift_right_m1 <= (right_m0 != '0);
      left_m1        <= left_m0;
      right_m1       <= right_m0;
      exp_m1         <= exp_m0;
    end
  end

  // Add the rows
  assign prod = sum_m1 + carry_m1;

  always_ff @(posedge clk) begin
    if (advance) begin
      en_m2          <= en_m1;
      pass_m2        <= pass_m1;
      class_m2       <= class_m1;
      sign_m2        <= sign_m1;
      prod_m2        <= prod;
      norm_m2        <= norm_m1;
      shift_right_m2 <= shift_right_m1;
      left_m2        <= left_m1;
      right_m2       <= right_m1;
      exp_m2         <= exp_m1;
    end
  end

  // Shift the product into place
  assign prod_left = prod_m2 << left_m2;
  assign prod_right = {prod_m2, 49'd0} >> right_m2;
  assign frame = shift_right_m2 ? prod_right[96:49] : prod_left;

  // Finish the normalization
  assign extra = norm_m2 && !frame[47];
  assign fixed = extra ? {frame[46:0], 1'b0} : frame;

  always_ff @(posedge clk) begin
    if (advance) begin
      en_m3        <= en_m2;
      pass_m3      <= pass_m2;
      class_m3     <= class_m2;
      sign_m3      <= sign_m2;
      tiny_m3      <= !norm_m2 && !frame[47];
      mant_m3      <= fixed[47:24];
      guard_m3     <= fixed[23];
      sticky_m3    <= (fixed[22:0] != '0) || (shift_right_m2 && (prod_right[48:0] != '0));
      exp_field_m3 <= extra ? (exp_m2 - 9'd1) : exp_m2;
    end
  end

  // Round
  assign round_up = guard_m3 && (sticky_m3 || mant_m3[0]);
  assign packed_sum = {exp_field_m3, 23'd0} + {8'd0, mant_m3} + 32'(round_up);
  assign ovf = (packed_sum[31:23] >= 9'd255);

  always_comb begin
    flags  = '0;
    result = {sign_m3, packed_sum[30:0]};
    case (class_m3)
      CLASS_NAN: begin
        result = FP32_QNAN;
        flags.invalid = 1'b1;
      end
      CLASS_INF:  result = {sign_m3, 8'hFF, 23'd0};
      CLASS_ZERO: result = {sign_m3, 31'd0};
      default: begin
        if (ovf) begin
          result = {sign_m3, 8'hFF, 23'd0};
          flags.overflow = 1'b1;
        end
        flags.underflow = tiny_m3 && (guard_m3 || sticky_m3);
      end
    endcase
    if (!en_m3) begin
      result = pass_m3;
      flags  = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      fmul_result_m4 <= result;
      fmul_flags_m4  <= flags;
    end
  end

endmodule
