// Softmax fixed-point score, one lane

module dv_smx_score
  import dv_smx_pkg::*;
#(
    parameter int unsigned TAG_W = 8
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      enable,
    input  logic                      score_valid_s0,
    input  logic          [     31:0] score_x_s0,
    input  logic                      score_masked_s0,
    input  dv_smx_const_t             score_c_s0,
    input  logic          [TAG_W-1:0] score_tag_s0,
    output logic                      score_valid_s4,
    output dv_smx_score_t             score_y_s4,
    output logic          [TAG_W-1:0] score_tag_s4
);

  localparam int unsigned SIG_W = 24;
  localparam int unsigned C_W = 32;
  localparam int unsigned PROD_W = SIG_W + C_W;
  localparam int unsigned HALF_W = Y_W + 1;
  localparam int unsigned SHIFT_W = 6;
  // |x * c| * 2^24 = Sx * sig * 2^(Ex + exp - 126)
  localparam logic signed [10:0] EXP_BIAS = 11'sd126;
  // From this exponent up the product is at least 2^47, so the score saturates
  localparam logic signed [10:0] SAT_EXP = -11'sd7;
  localparam logic signed [10:0] SHIFT_OUT = 11'sd56;

  logic          [        7:0] exp_field;
  logic          [  SIG_W-1:0] sig;
  logic                        x_nan;
  logic                        x_inf;
  dv_smx_class_e               class_s0;
  logic signed   [       10:0] scale_exp;
  logic signed   [       10:0] shift_wide;
  logic          [ PROD_W-1:0] rows       [SIG_W];
  logic          [ PROD_W-1:0] rows_sum;
  logic          [ PROD_W-1:0] rows_carry;

  logic          [        3:0] valid_q;
  logic          [  TAG_W-1:0] tag_q      [    4];
  dv_smx_class_e               class_q    [    3];
  logic                        sign_q     [    3];
  logic                        sat_q      [    2];
  logic                        zero_q     [    2];
  logic          [SHIFT_W-1:0] shift_q    [    2];
  logic          [ PROD_W-1:0] sum_s1;
  logic          [ PROD_W-1:0] carry_s1;
  logic          [ PROD_W-1:0] prod_s2;

  // The bits below the half are dropped by the floor of the shift
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [ PROD_W-1:0] shifted;
  logic          [ HALF_W-1:0] rounded;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [ HALF_W-1:0] half;
  logic          [ HALF_W-1:0] flip_s3;
  logic                        sat_s3;
  dv_smx_score_t               score;

  // Classify the score. A masked score is -Inf whatever it holds.
  assign exp_field = score_x_s0[30:23];
  assign sig = {(exp_field != '0), score_x_s0[22:0]};
  assign x_nan = (exp_field == 8'hFF) && (score_x_s0[22:0] != '0);
  assign x_inf = (exp_field == 8'hFF) && (score_x_s0[22:0] == '0);

  always_comb begin
    if (score_masked_s0) begin
      class_s0 = SMX_NEG_INF;
    end else if (x_nan) begin
      class_s0 = SMX_NAN;
    end else if (x_inf) begin
      class_s0 = score_x_s0[31] ? SMX_NEG_INF : SMX_POS_INF;
    end else begin
      class_s0 = SMX_FINITE;
    end
  end

  // Plan the shift. The rounded score is the product shifted right by one less than minus its
  // exponent, plus one, halved. A subnormal score has an exponent of at most -27 here, so only
  // a normal one can saturate, and its product always has its top bit at 54 or 55.
  assign scale_exp = signed'({3'b000, ((exp_field == '0) ? 8'd1 : exp_field)}) +
      signed'({score_c_s0.exp[9], score_c_s0.exp}) - EXP_BIAS;
  assign shift_wide = -scale_exp - 11'sd1;

  // Multiply the significands
  always_comb begin
    for (int row = 0; row < SIG_W; row++) begin
      rows[row] = sig[row] ? (PROD_W'(score_c_s0.sig) << row) : '0;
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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (enable) begin
      valid_q <= {valid_q[2:0], score_valid_s0};
    end
  end

  always_ff @(posedge clk) begin
    if (enable) begin
      tag_q[0]   <= score_tag_s0;
      class_q[0] <= class_s0;
      sign_q[0]  <= score_x_s0[31] ^ score_c_s0.sign;
      sat_q[0]   <= (scale_exp >= SAT_EXP) && (sig != '0) && !score_c_s0.zero;
      zero_q[0]  <= (shift_wide >= SHIFT_OUT) || (sig == '0) || score_c_s0.zero;
      shift_q[0] <= shift_wide[SHIFT_W-1:0];
      sum_s1     <= rows_sum;
      carry_s1   <= rows_carry;
      for (int i = 1; i < 4; i++) begin
        tag_q[i] <= tag_q[i-1];
      end
      for (int i = 1; i < 3; i++) begin
        class_q[i] <= class_q[i-1];
        sign_q[i]  <= sign_q[i-1];
      end
      sat_q[1]   <= sat_q[0];
      zero_q[1]  <= zero_q[0];
      shift_q[1] <= shift_q[0];
    end
  end

  // Add the rows
  always_ff @(posedge clk) begin
    if (enable) begin
      prod_s2 <= sum_s1 + carry_s1;
    end
  end

  // Shift the doubled score into place and complement it when negative. The increment is left
  // to the next stage, because the shift and the increment together miss the clock, and the
  // sign is applied here because the increment alone fills that stage.
  assign shifted = prod_s2 >> shift_q[1];
  assign half = zero_q[1] ? '0 : shifted[HALF_W-1:0];

  always_ff @(posedge clk) begin
    if (enable) begin
      flip_s3 <= half ^ {HALF_W{sign_q[1]}};
      sat_s3  <= sat_q[1] || half[HALF_W-1] || (half[Y_W-1:0] == '1);
    end
  end

  // Round half away from zero and finish the sign in one increment. With m the score doubled
  // and floored, the magnitude is (m + 1) / 2 and its negative is (-m) / 2, both floored.
  assign rounded = flip_s3 + HALF_W'(1);

  always_comb begin
    score.cls = class_q[2];
    score.y   = '0;
    if (class_q[2] == SMX_FINITE) begin
      if (sat_s3) begin
        score.y = sign_q[2] ? -signed'({1'b0, Y_MAX}) : signed'({1'b0, Y_MAX});
      end else begin
        score.y = rounded[HALF_W-1:1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (enable) begin
      score_y_s4 <= score;
    end
  end

  assign score_valid_s4 = valid_q[3];
  assign score_tag_s4   = tag_q[3];

endmodule
