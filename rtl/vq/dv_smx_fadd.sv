// Softmax FP32 add

module dv_smx_fadd
  import dv_smx_pkg::*;
#(
    parameter int unsigned TAG_W = 1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             enable,
    input  logic             fadd_valid_f0,
    input  logic [     31:0] fadd_a_f0,
    input  logic [     31:0] fadd_b_f0,
    input  logic [TAG_W-1:0] fadd_tag_f0,
    output logic             fadd_valid_f3,
    output logic [     31:0] fadd_sum_f3,
    output logic [TAG_W-1:0] fadd_tag_f3
);

  localparam int unsigned FRAME_W = 27;
  localparam int unsigned SHIFT_W = 5;
  localparam int unsigned LOW_W = 10;
  localparam int unsigned HIGH_W = FRAME_W - LOW_W;

  typedef enum logic [1:0] {
    CLASS_FINITE = 2'd0,
    CLASS_INF    = 2'd1,
    CLASS_NAN    = 2'd2
  } dv_fp_class_e;

  typedef struct packed {
    logic sign;
    logic [7:0] exp;
    logic [FRAME_W-1:0] frame;
    logic nan;
    logic infinite;
  } dv_fp_operand_t;

  // Count leading zeros of a frame, 27 when it is zero
  function automatic logic [SHIFT_W-1:0] lead_zeros(logic [FRAME_W-1:0] value);
    logic [31:0]      word;
    logic [15:0]      pair_zero;
    logic [15:0]      pair_count;
    logic [ 7:0]      nibble_zero;
    logic [ 7:0][1:0] nibble_count;
    logic [ 3:0]      byte_zero;
    logic [ 3:0][2:0] byte_count;
    logic [ 1:0][3:0] half_count;
    logic             upper_zero;
    word = {value, 5'h1F};

    // Count within bit pairs, then merge neighbours up to the whole word
    for (int i = 0; i < 16; i++) begin
      pair_zero[i]  = (word[2*i+:2] == '0);
      pair_count[i] = !word[2*i+1];
    end
    for (int i = 0; i < 8; i++) begin
      nibble_zero[i]  = pair_zero[2*i+1] && pair_zero[2*i];
      nibble_count[i] = pair_zero[2*i+1] ? {1'b1, pair_count[2*i]} : {1'b0, pair_count[2*i+1]};
    end
    for (int i = 0; i < 4; i++) begin
      byte_zero[i]  = nibble_zero[2*i+1] && nibble_zero[2*i];
      byte_count[i] = nibble_zero[2*i+1] ? {1'b1, nibble_count[2*i]} : {1'b0, nibble_count[2*i+1]};
    end
    for (int i = 0; i < 2; i++) begin
      half_count[i] = byte_zero[2*i+1] ? {1'b1, byte_count[2*i]} : {1'b0, byte_count[2*i+1]};
    end
    upper_zero = byte_zero[3] && byte_zero[2];
    return upper_zero ? {1'b1, half_count[0]} : {1'b0, half_count[1]};
  endfunction

  // Shift right, gathering the lost bits into the bottom bit
  function automatic logic [FRAME_W-1:0] align(logic [FRAME_W-1:0] value, logic [7:0] distance);
    logic [FRAME_W-1:0] shifted;
    logic               sticky;
    if (distance > 8'(FRAME_W - 1)) begin
      shifted = '0;
      sticky  = (value != '0);
    end else begin
      shifted = value >> distance[SHIFT_W-1:0];
      sticky  = ((value & ~({FRAME_W{1'b1}} << distance[SHIFT_W-1:0])) != '0);
    end
    return {shifted[FRAME_W-1:1], shifted[0] | sticky};
  endfunction

  // Unpack an FP32 value; a subnormal takes exponent 1
  function automatic dv_fp_operand_t unpack(logic [31:0] value);
    dv_fp_operand_t operand;
    operand.sign = value[31];
    operand.exp = (value[30:23] == '0) ? 8'd1 : value[30:23];
    operand.frame = {(value[30:23] != '0), value[22:0], 3'b000};
    operand.nan = (value[30:23] == 8'hFF) && (value[22:0] != '0);
    operand.infinite = (value[30:23] == 8'hFF) && (value[22:0] == '0);
    return operand;
  endfunction

  dv_fp_operand_t               a;
  dv_fp_operand_t               b;
  logic                         a_behind;
  logic                         b_behind;
  logic           [        7:0] a_ahead;
  logic           [        7:0] b_ahead;
  logic           [FRAME_W-1:0] a_frame;
  logic           [FRAME_W-1:0] b_frame;
  dv_fp_class_e                 class_f0;

  logic                         valid_f1;
  logic           [  TAG_W-1:0] tag_f1;
  dv_fp_class_e                 class_f1;
  logic                         inf_sign_f1;
  logic                         a_sign_f1;
  logic                         b_sign_f1;
  logic                         sub_f1;
  logic           [        7:0] exp_f1;
  logic           [FRAME_W-1:0] reach_f1;
  logic           [ HIGH_W-1:0] a_high_f1;
  logic           [ HIGH_W-1:0] b_high_f1;
  logic           [    LOW_W:0] total_low_f1;
  logic           [    LOW_W:0] forward_low_f1;
  logic           [    LOW_W:0] backward_low_f1;

  logic           [   HIGH_W:0] total_high;
  logic           [   HIGH_W:0] forward_high;
  logic           [   HIGH_W:0] backward_high;
  logic           [  FRAME_W:0] total;
  logic           [  FRAME_W:0] forward;
  logic           [  FRAME_W:0] backward;
  logic           [  FRAME_W:0] magnitude;
  logic                         sign;
  logic           [SHIFT_W-1:0] zeros;
  logic                         zero;
  logic                         below;
  logic           [SHIFT_W-1:0] total_zeros;
  logic           [SHIFT_W-1:0] forward_zeros;
  logic           [SHIFT_W-1:0] backward_zeros;
  logic                         total_below;
  logic                         forward_below;
  logic                         backward_below;

  logic                         valid_f2;
  logic           [  TAG_W-1:0] tag_f2;
  dv_fp_class_e                 class_f2;
  logic                         inf_sign_f2;
  logic                         sign_f2;
  logic                         zero_f2;
  logic           [        7:0] exp_f2;
  logic           [SHIFT_W-1:0] left_f2;
  logic           [  FRAME_W:0] magnitude_f2;

  logic           [FRAME_W-1:0] frame;
  logic           [        7:0] exp_field;
  logic           [       23:0] mant;
  logic                         round_up;
  logic           [       31:0] packed_sum;
  logic           [       31:0] result;

  assign a = unpack(fadd_a_f0);
  assign b = unpack(fadd_b_f0);

  // Compare the exponents
  assign a_ahead = a.exp - b.exp;
  assign b_ahead = b.exp - a.exp;
  assign a_behind = (b.exp > a.exp);
  assign b_behind = (a.exp > b.exp);

  always_comb begin
    if (a.nan || b.nan || (a.infinite && b.infinite && (a.sign != b.sign))) begin
      class_f0 = CLASS_NAN;
    end else if (a.infinite || b.infinite) begin
      class_f0 = CLASS_INF;
    end else begin
      class_f0 = CLASS_FINITE;
    end
  end

  // Align the operand with the lower exponent in its own place. The operands are not swapped,
  // so that the compare runs beside the shifts rather than ahead of them.
  assign a_frame = a_behind ? align(a.frame, b_ahead) : a.frame;
  assign b_frame = b_behind ? align(b.frame, a_ahead) : b.frame;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_f1 <= 1'b0;
    end else if (enable) begin
      valid_f1 <= fadd_valid_f0;
    end
  end

  // Add the low bits of the frames beside the alignment, with the carry or borrow in the top bit
  // of each sum. The reach mask marks the frame bits that a left shift can move to the top
  // before the exponent reaches 1.
  always_ff @(posedge clk) begin
    if (enable) begin
      tag_f1          <= fadd_tag_f0;
      class_f1        <= class_f0;
      inf_sign_f1     <= a.infinite ? a.sign : b.sign;
      a_sign_f1       <= a.sign;
      b_sign_f1       <= b.sign;
      sub_f1          <= a.sign ^ b.sign;
      exp_f1          <= a_behind ? b.exp : a.exp;
      reach_f1        <= ~({FRAME_W{1'b1}} >> (a_behind ? b.exp : a.exp));
      a_high_f1       <= a_frame[FRAME_W-1:LOW_W];
      b_high_f1       <= b_frame[FRAME_W-1:LOW_W];
      total_low_f1    <= {1'b0, a_frame[LOW_W-1:0]} + {1'b0, b_frame[LOW_W-1:0]};
      forward_low_f1  <= {1'b0, a_frame[LOW_W-1:0]} - {1'b0, b_frame[LOW_W-1:0]};
      backward_low_f1 <= {1'b0, b_frame[LOW_W-1:0]} - {1'b0, a_frame[LOW_W-1:0]};
    end
  end

  // Finish the sums on the high bits. A negative difference means that b holds the higher
  // exponent or that both exponents are equal, and in both cases b was not shifted, so the
  // reverse difference is exact.
  always_comb begin
    total_high    = {1'b0, a_high_f1} + {1'b0, b_high_f1} + (HIGH_W + 1)'(total_low_f1[LOW_W]);
    forward_high  = {1'b0, a_high_f1} - {1'b0, b_high_f1} - (HIGH_W + 1)'(forward_low_f1[LOW_W]);
    backward_high = {1'b0, b_high_f1} - {1'b0, a_high_f1} - (HIGH_W + 1)'(backward_low_f1[LOW_W]);
  end

  assign total          = {total_high, total_low_f1[LOW_W-1:0]};
  assign forward        = {forward_high, forward_low_f1[LOW_W-1:0]};
  assign backward       = {backward_high, backward_low_f1[LOW_W-1:0]};

  // Count the leading zeros of every candidate beside the adders, so that the select on the
  // borrow follows the counts instead of feeding them
  assign total_zeros    = lead_zeros(total[FRAME_W-1:0]);
  assign forward_zeros  = lead_zeros(forward[FRAME_W-1:0]);
  assign backward_zeros = lead_zeros(backward[FRAME_W-1:0]);
  assign total_below    = ((total[FRAME_W-1:0] & reach_f1) == '0);
  assign forward_below  = ((forward[FRAME_W-1:0] & reach_f1) == '0);
  assign backward_below = ((backward[FRAME_W-1:0] & reach_f1) == '0);

  always_comb begin
    if (!sub_f1) begin
      magnitude = total;
      sign      = a_sign_f1;
      zeros     = total_zeros;
      below     = total_below;
      zero      = (total == '0);
    end else if (forward[FRAME_W]) begin
      magnitude = backward;
      sign      = b_sign_f1;
      zeros     = backward_zeros;
      below     = backward_below;
      zero      = 1'b0;
    end else begin
      magnitude = forward;
      sign      = a_sign_f1;
      zeros     = forward_zeros;
      below     = forward_below;
      zero      = (forward == '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_f2 <= 1'b0;
    end else if (enable) begin
      valid_f2 <= valid_f1;
    end
  end

  // Limit the left shift at the subnormal exponent. An exact zero is +0 unless both operands
  // are -0.
  always_ff @(posedge clk) begin
    if (enable) begin
      tag_f2       <= tag_f1;
      class_f2     <= class_f1;
      inf_sign_f2  <= inf_sign_f1;
      sign_f2      <= zero ? (a_sign_f1 && !sub_f1) : sign;
      zero_f2      <= zero;
      exp_f2       <= exp_f1;
      left_f2      <= below ? SHIFT_W'(exp_f1 - 8'd1) : zeros;
      magnitude_f2 <= magnitude;
    end
  end

  // Normalize. The exponent field is one less than the exponent, because the leading one of
  // the significand adds into it.
  always_comb begin
    if (magnitude_f2[FRAME_W]) begin
      frame     = {magnitude_f2[FRAME_W:2], magnitude_f2[1] | magnitude_f2[0]};
      exp_field = exp_f2;
    end else begin
      frame     = magnitude_f2[FRAME_W-1:0] << left_f2;
      exp_field = exp_f2 - 8'd1 - 8'(left_f2);
    end
  end

  // Round to nearest even and pack
  assign mant       = frame[FRAME_W-1:3];
  assign round_up   = frame[2] && ((frame[1:0] != '0) || mant[0]);
  assign packed_sum = {1'b0, exp_field, 23'd0} + {8'd0, mant} + 32'(round_up);

  always_comb begin
    unique case (class_f2)
      CLASS_NAN: result = SMX_QNAN;
      CLASS_INF: result = {inf_sign_f2, 8'hFF, 23'd0};
      default: begin
        if (zero_f2) begin
          result = {sign_f2, 31'd0};
        end else if (packed_sum[31:23] >= 9'd255) begin
          result = {sign_f2, 8'hFF, 23'd0};
        end else begin
          result = {sign_f2, packed_sum[30:0]};
        end
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fadd_valid_f3 <= 1'b0;
    end else if (enable) begin
      fadd_valid_f3 <= valid_f2;
    end
  end

  always_ff @(posedge clk) begin
    if (enable) begin
      fadd_sum_f3 <= result;
      fadd_tag_f3 <= tag_f2;
    end
  end

endmodule
