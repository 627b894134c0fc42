// FP32 add, five stages

module dv_vec_fadd
  import dv_pkg::*;
  import dv_vq_pkg::*;
(
    input  logic             clk,
    input  logic             advance,
    input  logic             fadd_en_a0,
    input  logic      [31:0] fadd_a_a0,
    input  logic      [31:0] fadd_b_a0,
    output logic      [31:0] fadd_result_a5,
    output dv_flags_t        fadd_flags_a5
);

  localparam int unsigned FRAME_W = 27;

  typedef enum logic [1:0] {
    CLASS_FINITE = 2'd0,
    CLASS_INF    = 2'd1,
    CLASS_NAN    = 2'd2
  } dv_fp_class_e;

  // Count leading zeros of the 27-bit frame, 27 when it is zero
  function automatic logic [4:0] lead_zeros(logic [FRAME_W-1:0] value);
    logic [31:0] word;
    logic [ 4:0] count;
    word = {value, 5'h1F};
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

  // Align one operand to the exponent of the other, with a sticky bit at the bottom
  function automatic logic [FRAME_W-1:0] align(logic [FRAME_W-1:0] value, logic [7:0] distance);
    logic [FRAME_W-1:0] shifted;
    logic               sticky;
    if (distance > 8'(FRAME_W - 1)) begin
      shifted = '0;
      sticky  = (value != '0);
    end else begin
      shifted = value >> distance[4:0];
      sticky  = ((value & ~({FRAME_W{1'b1}} << distance[4:0])) != '0);
    end
    return {shifted[FRAME_W-1:1], shifted[0] | sticky};
  endfunction

  // Operand fields
  logic                       a_nan;
  logic                       b_nan;
  logic                       a_inf;
  logic                       b_inf;
  logic                       a_zero;
  logic                       b_zero;
  logic         [        7:0] a_exp;
  logic         [        7:0] b_exp;
  logic         [FRAME_W-1:0] a_frame;
  logic         [FRAME_W-1:0] b_frame;
  logic         [FRAME_W-1:0] a_reach;
  logic         [FRAME_W-1:0] b_reach;
  logic                       swap;
  dv_fp_class_e               class_a0;
  logic                       inf_sign_a0;

  logic                       en_a1;
  logic         [       31:0] pass_a1;
  dv_fp_class_e               class_a1;
  logic                       inf_sign_a1;
  logic                       zero_sign_a1;
  logic                       sign_a1;
  logic                       sub_a1;
  logic         [        7:0] exp_a1;
  logic         [        4:0] floor_a1;
  logic         [FRAME_W-1:0] reach_a1;
  logic         [FRAME_W-1:0] greater_a1;
  logic         [FRAME_W-1:0] lesser_a1;
  logic         [        7:0] distance_a1;

  logic                       en_a2;
  logic         [       31:0] pass_a2;
  dv_fp_class_e               class_a2;
  logic                       inf_sign_a2;
  logic                       zero_sign_a2;
  logic                       sign_a2;
  logic                       sub_a2;
  logic         [        7:0] exp_a2;
  logic         [        4:0] floor_a2;
  logic         [FRAME_W-1:0] reach_a2;
  logic         [FRAME_W-1:0] greater_a2;
  logic         [FRAME_W-1:0] lesser_a2;

  logic         [       27:0] sum;

  logic                       en_a3;
  logic         [       31:0] pass_a3;
  dv_fp_class_e               class_a3;
  logic                       inf_sign_a3;
  logic                       zero_sign_a3;
  logic                       sign_a3;
  logic         [        7:0] exp_a3;
  logic         [        4:0] floor_a3;
  logic         [FRAME_W-1:0] reach_a3;
  logic         [       27:0] sum_a3;

  logic         [        4:0] zeros;
  logic         [        4:0] left;
  logic         [FRAME_W-1:0] frame;
  logic         [        7:0] exp_field;
  logic         [       23:0] mant;
  logic                       guard;
  logic                       sticky;

  logic                       en_a4;
  logic         [       31:0] pass_a4;
  dv_fp_class_e               class_a4;
  logic                       inf_sign_a4;
  logic                       zero_sign_a4;
  logic                       sign_a4;
  logic                       sum_zero_a4;
  logic         [        7:0] exp_field_a4;
  logic         [       23:0] mant_a4;
  logic                       round_up_a4;

  logic         [       31:0] packed_sum;
  logic                       ovf;
  logic         [       31:0] result;
  dv_flags_t                  flags;

  assign a_nan   = (fadd_a_a0[30:23] == 8'hFF) && (fadd_a_a0[22:0] != '0);
  assign b_nan   = (fadd_b_a0[30:23] == 8'hFF) && (fadd_b_a0[22:0] != '0);
  assign a_inf   = (fadd_a_a0[30:23] == 8'hFF) && (fadd_a_a0[22:0] == '0);
  assign b_inf   = (fadd_b_a0[30:23] == 8'hFF) && (fadd_b_a0[22:0] == '0);
  assign a_zero  = (fadd_a_a0[30:0] == '0);
  assign b_zero  = (fadd_b_a0[30:0] == '0);
  assign a_exp   = (fadd_a_a0[30:23] == '0) ? 8'd1 : fadd_a_a0[30:23];
  assign b_exp   = (fadd_b_a0[30:23] == '0) ? 8'd1 : fadd_b_a0[30:23];
  assign a_frame = {(fadd_a_a0[30:23] != '0), fadd_a_a0[22:0], 3'b000};
  assign b_frame = {(fadd_b_a0[30:23] != '0), fadd_b_a0[22:0], 3'b000};

  // Mark the frame bits that a left shift may clear before the exponent reaches 1
  assign a_reach = ~({FRAME_W{1'b1}} >> a_exp);
  assign b_reach = ~({FRAME_W{1'b1}} >> b_exp);

  // Order the operands by magnitude
  assign swap    = (fadd_b_a0[30:0] > fadd_a_a0[30:0]);

  always_comb begin
    inf_sign_a0 = a_inf ? fadd_a_a0[31] : fadd_b_a0[31];
    if (a_nan || b_nan || (a_inf && b_inf && (fadd_a_a0[31] != fadd_b_a0[31]))) begin
      class_a0 = CLASS_NAN;
    end else if (a_inf || b_inf) begin
      class_a0 = CLASS_INF;
    end else begin
      class_a0 = CLASS_FINITE;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      en_a1        <= fadd_en_a0;
      pass_a1      <= fadd_a_a0;
      class_a1     <= class_a0;
      inf_sign_a1  <= inf_sign_a0;
      zero_sign_a1 <= a_zero && b_zero && fadd_a_a0[31] && fadd_b_a0[31];
      sign_a1      <= swap ? fadd_b_a0[31] : fadd_a_a0[31];
      sub_a1       <= fadd_a_a0[31] ^ fadd_b_a0[31];
      exp_a1       <= swap ? b_exp : a_exp;
      floor_a1     <= swap ? 5'(b_exp - 8'd1) : 5'(a_exp - 8'd1);
      reach_a1     <= swap ? b_reach : a_reach;
      greater_a1   <= swap ? b_frame : a_frame;
      lesser_a1    <= swap ? a_frame : b_frame;
      distance_a1  <= swap ? (b_exp - a_exp) : (a_exp - b_exp);
    end
  end

  // Align the lesser operand to the greater
  always_ff @(posedge clk) begin
    if (advance) begin
      en_a2        <= en_a1;
      pass_a2      <= pass_a1;
      class_a2     <= class_a1;
      inf_sign_a2  <= inf_sign_a1;
      zero_sign_a2 <= zero_sign_a1;
      sign_a2      <= sign_a1;
      sub_a2       <= sub_a1;
      exp_a2       <= exp_a1;
      floor_a2     <= floor_a1;
      reach_a2     <= reach_a1;
      greater_a2   <= greater_a1;
      lesser_a2    <= align(lesser_a1, distance_a1);
    end
  end

  // Add or subtract
  assign sum = sub_a2 ? ({1'b0, greater_a2} - {1'b0, lesser_a2}) :
      ({1'b0, greater_a2} + {1'b0, lesser_a2});

  always_ff @(posedge clk) begin
    if (advance) begin
      en_a3        <= en_a2;
      pass_a3      <= pass_a2;
      class_a3     <= class_a2;
      inf_sign_a3  <= inf_sign_a2;
      zero_sign_a3 <= zero_sign_a2;
      sign_a3      <= sign_a2;
      exp_a3       <= exp_a2;
      floor_a3     <= floor_a2;
      reach_a3     <= reach_a2;
      sum_a3       <= sum;
    end
  end

  // Normalize, stopping at the subnormal exponent. The exponent field is one less than the
  // exponent, because the leading one of the significand adds into it.
  assign zeros = lead_zeros(sum_a3[FRAME_W-1:0]);
  assign left  = ((sum_a3[FRAME_W-1:0] & reach_a3) == '0) ? floor_a3 : zeros;

  always_comb begin
    if (sum_a3[FRAME_W]) begin
      frame     = {sum_a3[FRAME_W:2], sum_a3[1] | sum_a3[0]};
      exp_field = exp_a3;
    end else begin
      frame     = sum_a3[FRAME_W-1:0] << left;
      exp_field = exp_a3 - 8'd1 - 8'(left);
    end
  end

  assign mant   = frame[26:3];
  assign guard  = frame[2];
  assign sticky = (frame[1:0] != '0);

  always_ff @(posedge clk) begin
    if (advance) begin
      en_a4        <= en_a3;
      pass_a4      <= pass_a3;
      class_a4     <= class_a3;
      inf_sign_a4  <= inf_sign_a3;
      zero_sign_a4 <= zero_sign_a3;
      sign_a4      <= sign_a3;
      sum_zero_a4  <= (sum_a3 == '0);
      exp_field_a4 <= exp_field;
      mant_a4      <= mant;
      round_up_a4  <= guard && (sticky || mant[0]);
    end
  end

  // Round and pack
  assign packed_sum = {1'b0, exp_field_a4, 23'd0} + {8'd0, mant_a4} + 32'(round_up_a4);
  assign ovf = (packed_sum[31:23] >= 9'd255);

  always_comb begin
    flags  = '0;
    result = {sign_a4, packed_sum[30:0]};
    case (class_a4)
      CLASS_NAN: begin
        result = FP32_QNAN;
        flags.invalid = 1'b1;
      end
      CLASS_INF: result = {inf_sign_a4, 8'hFF, 23'd0};
      default: begin
        if (sum_zero_a4) begin
          result = {zero_sign_a4, 31'd0};
        end else if (ovf) begin
          result = {sign_a4, 8'hFF, 23'd0};
          flags.overflow = 1'b1;
        end
      end
    endcase
    if (!en_a4) begin
      result = pass_a4;
      flags  = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      fadd_result_a5 <= result;
      fadd_flags_a5  <= flags;
    end
  end

endmodule
