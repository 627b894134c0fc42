// PE floating-point adder, two stages to an FP32 result

module dv_pe_fadd_core
  import dv_pe_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          fadd_in_valid,
    input  dv_pe_fop_t                    fadd_in_a,
    input  dv_pe_fop_t                    fadd_in_b,
    input  dv_pe_falign_t                 fadd_in_align,
    input  logic signed   [PE_BEXP_W-1:0] fadd_in_next_exp,
    output logic                          fadd_out_valid,
    output logic          [         31:0] fadd_out_sum,
    output dv_pe_fop_t                    fadd_out_op,
    output dv_pe_falign_t                 fadd_out_next_align
);

  localparam int unsigned EXT_W = PE_SIG_W + 3;
  localparam int unsigned SUM_W = EXT_W + 1;
  localparam int unsigned LZC_W = 32;
  localparam int unsigned LZC_COUNT_W = $clog2(LZC_W) + 1;
  localparam int unsigned KEPT_W = 24;
  localparam int unsigned FRAC_W = KEPT_W - 1;
  localparam int unsigned FRAC_LSB = SUM_W - KEPT_W;
  localparam int unsigned ROUND_SHIFTS = 5;
  localparam logic signed [PE_BEXP_W-1:0] EXP_MAX = PE_BEXP_W'(255);

  logic          [       EXT_W-1:0]                 a_shifted;
  logic          [       EXT_W-1:0]                 b_shifted;
  logic          [       LZC_W-1:0]                 a_reversed;
  logic          [       LZC_W-1:0]                 b_reversed;
  logic          [ LZC_COUNT_W-1:0]                 a_trailing_zeros;
  logic          [ LZC_COUNT_W-1:0]                 b_trailing_zeros;
  logic                                             a_shifted_lost;
  logic                                             b_shifted_lost;
  logic          [       SUM_W-1:0]                 a_marker;
  logic          [       SUM_W-1:0]                 b_marker;
  logic          [       EXT_W-1:0]                 a_ext;
  logic          [       EXT_W-1:0]                 b_ext;
  logic                                             lost;
  logic                                             subtract;
  logic signed   [   PE_BEXP_W-1:0]                 larger_exp;
  logic          [       SUM_W-1:0]                 a_sum;
  logic          [       SUM_W-1:0]                 a_diff;
  logic          [       SUM_W-1:0]                 a_diff_reversed;
  logic          [       SUM_W-1:0]                 a_far_diff;
  logic          [       SUM_W-1:0]                 b_sum;
  logic          [       SUM_W-1:0]                 b_diff;
  logic          [       SUM_W-1:0]                 b_far_diff;
  logic          [       SUM_W-1:0]                 magnitude_main;
  logic          [       SUM_W-1:0]                 magnitude_other;
  logic                                             sign_main;
  logic                                             sign_other;

  logic                                             valid_s1;
  logic          [       SUM_W-1:0]                 magnitude_main_s1;
  logic          [       SUM_W-1:0]                 magnitude_other_s1;
  logic                                             subtract_s1;
  logic                                             sign_main_s1;
  logic                                             sign_other_s1;
  logic                                             use_other;
  logic          [       SUM_W-1:0]                 magnitude_s1;
  logic                                             sign_s1;
  logic                                             lost_s1;
  logic signed   [   PE_BEXP_W-1:0]                 exp_s1;
  logic          [       SUM_W-1:0]                 limit_marker_s1;
  logic                                             zero_sign_s1;
  logic                                             nan_s1;
  logic                                             inf_s1;
  logic                                             inf_sign_s1;

  logic          [       SUM_W-1:0]                 lead_search;
  logic          [ LZC_COUNT_W-1:0]                 lead_count;
  logic          [ROUND_SHIFTS-1:0]                 round_select;
  logic                                             round_path;

  logic          [ROUND_SHIFTS-1:0][    KEPT_W-1:0] round_kept_by_shift;
  logic          [ROUND_SHIFTS-1:0]                 round_bit_by_shift;
  logic          [ROUND_SHIFTS-1:0]                 round_sticky_by_shift;
  logic          [ROUND_SHIFTS-1:0]                 round_low_ones_by_shift;
  logic          [ROUND_SHIFTS-1:0][FP32_EXP_W-1:0] round_field_by_shift;
  logic          [ROUND_SHIFTS-1:0][FP32_EXP_W-1:0] carry_field_by_shift;
  logic          [ROUND_SHIFTS-1:0]                 round_huge_by_shift;
  logic          [ROUND_SHIFTS-1:0]                 carry_huge_by_shift;
  logic          [      KEPT_W-1:0]                 round_kept;
  logic                                             round_bit;
  logic                                             round_sticky;
  logic          [  FP32_EXP_W-1:0]                 round_field;
  logic          [  FP32_EXP_W-1:0]                 carry_field;
  logic                                             round_huge;
  logic                                             carry_huge;
  logic                                             round_low_ones;
  logic                                             round_up;
  logic          [      KEPT_W-2:0]                 round_fraction;
  logic                                             round_msb;
  logic                                             round_carry;
  logic                                             round_overflow;

  logic          [       SUM_W-1:0]                 normalized;
  logic          [  FP32_EXP_W-1:0]                 normal_field;

  logic                                             result_sign;

  logic                                             normal_keep;
  logic                                             carry_keep;
  logic                                             round_keep;
  logic          [  FP32_EXP_W-1:0]                 normal_base;
  logic                                             normal_borrow;
  logic signed   [     PE_BEXP_W:0]                 base_minus_next;
  logic signed   [     PE_BEXP_W:0]                 next_minus_base;
  dv_pe_falign_t                                    align_normal;
  dv_pe_falign_t                                    align_round;
  dv_pe_falign_t                                    align_carry;
  dv_pe_falign_t                                    align_one;
  dv_pe_falign_t                                    align_special;

  // Operand a is an FP32 value, and operand b is normalized unless its
  // exponent is 1 (an FP32 value or a block value). The sum can then only
  // cancel by more than four bits when the exponents differ by at most one,
  // which shifts out nothing and leaves the two low bits clear, so such a
  // sum is exact and far below the largest exponent. Stage 2 rounds shifts
  // of up to four bits and takes larger ones without rounding, on two paths
  // side by side. The caller aligns the operands with fadd_align, so that it
  // can do so ahead of an operand select.

  // The order of the exponents and the distance (fadd_align) only select
  // among results, so that their carry chain runs beside the shifters and
  // adders
  always_comb begin
    larger_exp = fadd_in_align.a_larger ? fadd_in_a.exp : fadd_in_b.exp;
    subtract   = fadd_in_a.sign ^ fadd_in_b.sign;
  end

  // Shift each operand by the low five bits of its exponent difference, as
  // if the other operand had the larger exponent. Bits shifted out only set
  // lost, below the rounding position. Lost comes from a compare with the
  // trailing zeros of the operand, which keeps the load on the shift amounts
  // to the shifters.
  always_comb begin
    a_ext = {fadd_in_a.sig, 3'b000};
    b_ext = {fadd_in_b.sig, 3'b000};
    a_shifted = a_ext >> fadd_in_align.shift_a;
    b_shifted = b_ext >> fadd_in_align.shift_b;
    a_reversed = '0;
    b_reversed = '0;
    for (int position = 0; position < EXT_W; position++) begin
      a_reversed[LZC_W-1-position] = a_ext[position];
      b_reversed[LZC_W-1-position] = b_ext[position];
    end
  end

  dv_pe_lzc #(
      .WIDTH(LZC_W)
  ) u_a_trailing (
      .lzc_in   (a_reversed),
      .lzc_count(a_trailing_zeros)
  );

  dv_pe_lzc #(
      .WIDTH(LZC_W)
  ) u_b_trailing (
      .lzc_in   (b_reversed),
      .lzc_count(b_trailing_zeros)
  );

  always_comb begin
    a_shifted_lost = (LZC_COUNT_W'(fadd_in_align.shift_a) > a_trailing_zeros);
    b_shifted_lost = (LZC_COUNT_W'(fadd_in_align.shift_b) > b_trailing_zeros);
  end

  // Mark the subnormal exponent of each operand, so that the leading-one
  // search of stage 2 stops there
  always_comb begin
    for (int position = 0; position < SUM_W; position++) begin
      a_marker[position] = (fadd_in_a.exp == PE_BEXP_W'(SUM_W - 1 - position));
      b_marker[position] = (fadd_in_b.exp == PE_BEXP_W'(SUM_W - 1 - position));
    end
  end

  // Add and subtract for both exponent orders, and for an operand that lies
  // so far below that only its lost bits count. The remainder lost from the
  // subtrahend lowers its difference by one, so that the truncated result
  // stays a floor. A difference adds the inverted subtrahend with the
  // borrow as its carry.
  dv_pe_add #(
      .WIDTH(SUM_W)
  ) u_a_sum (
      .add_a    (SUM_W'(a_ext)),
      .add_b    (SUM_W'(b_shifted)),
      .add_carry(1'b0),
      .add_sum  (a_sum)
  );

  dv_pe_add #(
      .WIDTH(SUM_W)
  ) u_a_diff (
      .add_a    (SUM_W'(a_ext)),
      .add_b    (~SUM_W'(b_shifted)),
      .add_carry(!b_shifted_lost),
      .add_sum  (a_diff)
  );

  dv_pe_add #(
      .WIDTH(SUM_W)
  ) u_a_diff_reversed (
      .add_a    (SUM_W'(b_shifted)),
      .add_b    (~SUM_W'(a_ext)),
      .add_carry(1'b1),
      .add_sum  (a_diff_reversed)
  );

  dv_pe_add #(
      .WIDTH(SUM_W)
  ) u_b_sum (
      .add_a    (SUM_W'(b_ext)),
      .add_b    (SUM_W'(a_shifted)),
      .add_carry(1'b0),
      .add_sum  (b_sum)
  );

  dv_pe_add #(
      .WIDTH(SUM_W)
  ) u_b_diff (
      .add_a    (SUM_W'(b_ext)),
      .add_b    (~SUM_W'(a_shifted)),
      .add_carry(!a_shifted_lost),
      .add_sum  (b_diff)
  );

  dv_pe_add #(
      .WIDTH(SUM_W)
  ) u_a_far_diff (
      .add_a    (SUM_W'(a_ext)),
      .add_b    ('1),
      .add_carry(!(|b_ext)),
      .add_sum  (a_far_diff)
  );

  dv_pe_add #(
      .WIDTH(SUM_W)
  ) u_b_far_diff (
      .add_a    (SUM_W'(b_ext)),
      .add_b    ('1),
      .add_carry(!(|a_ext)),
      .add_sum  (b_far_diff)
  );

  // Take the results of the actual order. A difference from the larger
  // exponent can only be negative if that operand is not normalized, which
  // needs exponent 1 and so only happens with a larger; stage 2 then takes
  // the reversed difference.
  always_comb begin
    if (fadd_in_align.a_larger) begin
      if (fadd_in_align.b_far) begin
        magnitude_main = subtract ? a_far_diff : SUM_W'(a_ext);
        magnitude_other = '0;
        lost = |b_ext;
      end else begin
        magnitude_main = subtract ? a_diff : a_sum;
        magnitude_other = a_diff_reversed;
        lost = b_shifted_lost;
      end
      sign_main  = fadd_in_a.sign;
      sign_other = fadd_in_b.sign;
    end else begin
      if (fadd_in_align.a_far) begin
        magnitude_main = subtract ? b_far_diff : SUM_W'(b_ext);
        lost = |a_ext;
      end else begin
        magnitude_main = subtract ? b_diff : b_sum;
        lost = a_shifted_lost;
      end
      magnitude_other = '0;
      sign_main = fadd_in_b.sign;
      sign_other = fadd_in_a.sign;
    end
  end

  // Stage 1 registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= fadd_in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (fadd_in_valid) begin
      magnitude_main_s1 <= magnitude_main;
      magnitude_other_s1 <= magnitude_other;
      subtract_s1 <= subtract;
      sign_main_s1 <= sign_main;
      sign_other_s1 <= sign_other;
      lost_s1 <= lost;
      exp_s1 <= larger_exp;
      limit_marker_s1 <= fadd_in_align.a_larger ? a_marker : b_marker;
      zero_sign_s1 <= fadd_in_a.sign && fadd_in_b.sign;
      nan_s1 <= fadd_in_a.nan || fadd_in_b.nan
             || (fadd_in_a.infinite && fadd_in_b.infinite && (fadd_in_a.sign != fadd_in_b.sign));
      inf_s1 <= fadd_in_a.infinite || fadd_in_b.infinite;
      inf_sign_s1 <= fadd_in_a.infinite ? fadd_in_a.sign : fadd_in_b.sign;
    end
  end

  // Keep the difference that is not negative
  always_comb begin
    use_other = subtract_s1 && magnitude_main_s1[SUM_W-1];
    magnitude_s1 = use_other ? magnitude_other_s1 : magnitude_main_s1;
    sign_s1 = use_other ? sign_other_s1 : sign_main_s1;
  end

  // Find the leading one, or the subnormal exponent if that comes first
  always_comb begin
    lead_search = magnitude_s1 | limit_marker_s1;
    round_path  = |lead_search[SUM_W-1-:ROUND_SHIFTS];
    for (int shift = 0; shift < ROUND_SHIFTS; shift++) begin
      round_select[shift] = lead_search[SUM_W-1-shift] && !(|(lead_search >> (SUM_W - shift)));
    end
  end

  dv_pe_lzc #(
      .WIDTH(LZC_W)
  ) u_lzc (
      .lzc_in   ({lead_search, (LZC_W - SUM_W)'(0)}),
      .lzc_count(lead_count)
  );

  // Rounding path: every short shift, then one increment
  always_comb begin
    for (int shift = 0; shift < ROUND_SHIFTS; shift++) begin
      logic [SUM_W-1:0] shifted;
      shifted = magnitude_s1 << shift;
      round_kept_by_shift[shift] = shifted[SUM_W-1:FRAC_LSB];
      round_bit_by_shift[shift] = shifted[FRAC_LSB-1];
      round_sticky_by_shift[shift] = |shifted[FRAC_LSB-2:0];
      round_low_ones_by_shift[shift] = &shifted[SUM_W-2:FRAC_LSB];
      round_field_by_shift[shift] = exp_s1[FP32_EXP_W-1:0] + FP32_EXP_W'(1) - FP32_EXP_W'(shift);
      carry_field_by_shift[shift] = exp_s1[FP32_EXP_W-1:0] + FP32_EXP_W'(2) - FP32_EXP_W'(shift);
      round_huge_by_shift[shift] = (exp_s1 >= EXP_MAX - PE_BEXP_W'(1) + PE_BEXP_W'(shift));
      carry_huge_by_shift[shift] = (exp_s1 >= EXP_MAX - PE_BEXP_W'(2) + PE_BEXP_W'(shift));
    end
    round_kept = '0;
    round_bit = 1'b0;
    round_sticky = lost_s1;
    round_low_ones = 1'b0;
    round_field = '0;
    carry_field = '0;
    round_huge = 1'b0;
    carry_huge = 1'b0;
    for (int shift = 0; shift < ROUND_SHIFTS; shift++) begin
      round_kept = round_kept | ({KEPT_W{round_select[shift]}} & round_kept_by_shift[shift]);
      round_bit = round_bit | (round_select[shift] && round_bit_by_shift[shift]);
      round_sticky = round_sticky | (round_select[shift] && round_sticky_by_shift[shift]);
      round_low_ones = round_low_ones | (round_select[shift] && round_low_ones_by_shift[shift]);
      round_field = round_field | ({FP32_EXP_W{round_select[shift]}} & round_field_by_shift[shift]);
      carry_field = carry_field | ({FP32_EXP_W{round_select[shift]}} & carry_field_by_shift[shift]);
      round_huge = round_huge | (round_select[shift] && round_huge_by_shift[shift]);
      carry_huge = carry_huge | (round_select[shift] && carry_huge_by_shift[shift]);
    end
  end

  // Round to nearest even once. The carry into and out of the leading bit
  // come from an all-ones test of the kept bits ahead of their select, so
  // that the exponent select does not wait for the increment.
  always_comb begin
    round_up = round_bit && (round_sticky || round_kept[0]);
    round_fraction = round_kept[KEPT_W-2:0] + (KEPT_W - 1)'(round_up);
    round_msb = round_kept[KEPT_W-1] ^ (round_up && round_low_ones);
    round_carry = round_kept[KEPT_W-1] && round_up && round_low_ones;
    if (round_carry) begin
      round_overflow = carry_huge;
    end else begin
      round_overflow = round_msb && round_huge;
    end
  end

  // Normalizing path: shifts of five bits or more, exact and below the
  // largest exponent
  always_comb begin
    normalized   = magnitude_s1 << lead_count;
    normal_field = exp_s1[FP32_EXP_W-1:0] + FP32_EXP_W'(1) - FP32_EXP_W'(lead_count);
    result_sign  = ((magnitude_s1 == '0) && !lost_s1) ? zero_sign_s1 : sign_s1;
  end

  // Pack the result
  always_comb begin
    if (nan_s1) begin
      fadd_out_sum = FP32_QNAN;
    end else if (inf_s1) begin
      fadd_out_sum = {inf_sign_s1, 8'hFF, 23'd0};
    end else if (round_path && round_overflow) begin
      fadd_out_sum = {result_sign, 8'hFF, 23'd0};
    end else if (!round_path) begin
      fadd_out_sum = {
        result_sign, normalized[SUM_W-1] ? normal_field : 8'd0, normalized[SUM_W-2:FRAC_LSB]
      };
    end else if (round_carry) begin
      fadd_out_sum = {result_sign, carry_field, 23'd0};
    end else begin
      fadd_out_sum = {result_sign, round_msb ? round_field : 8'd0, round_fraction};
    end
  end

  // Give the result unpacked as well, for a merge that takes it at once.
  // Each case sets the fields that fp32_unpack gives for its packed value,
  // with the zero test on each exponent candidate ahead of the select.
  always_comb begin
    normal_keep = normalized[SUM_W-1] && (normal_field != '0);
    carry_keep  = (carry_field != '0);
    round_keep  = round_msb && (round_field != '0);
  end

  always_comb begin
    logic [FP32_EXP_W-1:0] field;
    logic                  hidden;
    fadd_out_op.sign = result_sign;
    fadd_out_op.nan = nan_s1;
    fadd_out_op.infinite = 1'b0;
    fadd_out_op.sig = '0;
    field = '1;
    hidden = 1'b1;
    if (nan_s1) begin
      fadd_out_op.sign = FP32_QNAN[31];
      fadd_out_op.sig  = PE_SIG_W'({FP32_QNAN[FRAC_W-1:0], 3'b000});
    end else if (inf_s1) begin
      fadd_out_op.sign = inf_sign_s1;
      fadd_out_op.infinite = 1'b1;
    end else if (round_path && round_overflow) begin
      fadd_out_op.infinite = 1'b1;
    end else if (!round_path) begin
      field = normal_field;
      hidden = normal_keep;
      fadd_out_op.sig = PE_SIG_W'({normalized[SUM_W-2:FRAC_LSB], 3'b000});
    end else if (round_carry) begin
      field  = carry_field;
      hidden = carry_keep;
    end else begin
      field = round_field;
      hidden = round_keep;
      fadd_out_op.sig = PE_SIG_W'({round_fraction, 3'b000});
    end
    fadd_out_op.sig[PE_SIG_W-1] = hidden;
    fadd_out_op.exp = hidden ? PE_BEXP_W'(field) : PE_BEXP_W'(1);
  end

  // Align every exponent that the result can take against the exponent of
  // the next b operand, and pick one as the unpacked result does. Only the
  // leading-zero count of the normalizing path then lies ahead of a
  // subtract, so that the merge loop can register the alignment with its
  // operand. The normalizing exponent wraps like its 8-bit field, so both
  // wraps are aligned and the field's borrow picks one.
  always_comb begin
    normal_base = exp_s1[FP32_EXP_W-1:0] + FP32_EXP_W'(1);
    normal_borrow = ((FP32_EXP_W + 1)'(normal_base) < (FP32_EXP_W + 1)'(lead_count));
    base_minus_next = (PE_BEXP_W + 1)'(normal_base) - (PE_BEXP_W + 1)'(fadd_in_next_exp);
    next_minus_base = (PE_BEXP_W + 1)'(fadd_in_next_exp) - (PE_BEXP_W + 1)'(normal_base);
    if (normal_borrow) begin
      align_normal = fadd_align_diff(
        base_minus_next + (PE_BEXP_W + 1)'(256) - (PE_BEXP_W + 1)'(lead_count),
        next_minus_base - (PE_BEXP_W + 1)'(256) + (PE_BEXP_W + 1)'(lead_count)
      );
    end else begin
      align_normal = fadd_align_diff(
        base_minus_next - (PE_BEXP_W + 1)'(lead_count),
        next_minus_base + (PE_BEXP_W + 1)'(lead_count)
      );
    end
    align_round   = fadd_align(PE_BEXP_W'(round_field), fadd_in_next_exp);
    align_carry   = fadd_align(PE_BEXP_W'(carry_field), fadd_in_next_exp);
    align_one     = fadd_align(PE_BEXP_W'(1), fadd_in_next_exp);
    align_special = fadd_align(PE_BEXP_W'(255), fadd_in_next_exp);
  end

  always_comb begin
    if (nan_s1 || inf_s1 || (round_path && round_overflow)) begin
      fadd_out_next_align = align_special;
    end else if (!round_path) begin
      fadd_out_next_align = normal_keep ? align_normal : align_one;
    end else if (round_carry) begin
      fadd_out_next_align = carry_keep ? align_carry : align_one;
    end else begin
      fadd_out_next_align = round_keep ? align_round : align_one;
    end
  end

  assign fadd_out_valid = valid_s1;

endmodule
