// GELU and ReLU, one lane

module dv_vec_gelu
  import dv_pkg::*;
  import dv_vq_pkg::*;
(
    input  logic             clk,
    input  logic             advance,
    input  logic             act_relu_g0,
    input  logic             act_gelu_g0,
    input  logic      [31:0] act_x_g0,
    output logic      [31:0] act_result_g10,
    output dv_flags_t        act_flags_g10
);

  localparam int unsigned FRAC = 23;
  localparam int unsigned DEPTH = 10;
  localparam int unsigned T_SPLIT = 11;
  localparam int unsigned TERM1_W = 22 + 21 - T_SPLIT + 1;
  localparam int unsigned TERM2_W = 25 + 21 - T_SPLIT + 1;
  localparam logic [7:0] PHI_EXP = 8'd127;

  typedef enum logic [1:0] {
    ACT_PASS = 2'd0,
    ACT_RELU = 2'd1,
    ACT_GELU = 2'd2
  } dv_act_e;

  // Input classification
  logic        [        7:0] x_exp;
  logic                      x_nan;
  logic                      x_large;
  logic        [       25:0] x_fixed;
  logic        [        7:0] x_rshift;
  dv_act_e                   act_g0;
  logic        [       31:0] early_g0;
  logic                      early_invalid_g0;
  logic        [       23:0] tab_c0;
  logic        [       22:0] tab_c1;
  logic signed [       21:0] tab_c2;

  // Side path that skips the polynomial
  dv_act_e                   act_q             [DEPTH];
  logic        [       31:0] early_q           [DEPTH];
  logic                      early_invalid_q   [DEPTH];
  logic                      sign_q            [DEPTH];

  logic        [       31:0] x_q               [    6];

  // Coefficients and position, delayed to the stage that adds each
  logic        [       23:0] c0_q              [    4];
  logic        [       22:0] c1_q              [    2];
  logic        [       20:0] t_q               [    3];
  logic signed [       21:0] c2_g1;

  logic signed [TERM1_W-1:0] term1_hi_g2;
  logic signed [  TERM1_W:0] term1_lo_g2;
  logic signed [       46:0] sum1;
  logic signed [       24:0] p1_g3;
  logic signed [TERM2_W-1:0] term2_hi_g4;
  logic signed [  TERM2_W:0] term2_lo_g4;
  logic signed [       49:0] sum2;
  logic signed [       25:0] p0_g5;
  logic        [       23:0] clamped;
  logic        [       23:0] phi;
  logic        [       23:0] phi_g6;

  logic        [       31:0] product_g10;
  dv_flags_t                 product_flags_g10;

  // Classify the input
  assign x_exp = act_x_g0[30:23];
  assign x_nan = (x_exp == 8'hFF) && (act_x_g0[22:0] != '0);
  assign x_large = (x_exp >= 8'd130);
  assign x_rshift = 8'd129 - x_exp;
  assign x_fixed = (x_rshift > 8'd25) ? 26'd0 :
      (({(x_exp != '0), act_x_g0[22:0], 2'b00}) >> x_rshift[4:0]);

  always_comb begin
    act_g0 = act_gelu_g0 ? ACT_GELU : (act_relu_g0 ? ACT_RELU : ACT_PASS);
    early_invalid_g0 = 1'b0;
    early_g0 = act_x_g0;
    if ((act_g0 != ACT_PASS) && x_nan) begin
      early_g0 = FP32_QNAN;
      early_invalid_g0 = 1'b1;
    end else if (act_g0 == ACT_RELU) begin
      early_g0 = (act_x_g0[31] || (act_x_g0[30:0] == '0)) ? 32'h0 : act_x_g0;
    end else if (act_g0 == ACT_GELU) begin
      early_g0 = act_x_g0[31] ? 32'h8000_0000 : act_x_g0;
    end
  end

  // Look up the segment
  dv_vec_gelu_table u_table (
      .segment(x_fixed[25:21]),
      .coef0  (tab_c0),
      .coef1  (tab_c1),
      .coef2  (tab_c2)
  );

  // Delay the bypass result to the multiply's output
  always_ff @(posedge clk) begin
    if (advance) begin
      act_q[0]           <= (act_g0 == ACT_GELU) && (x_nan || x_large) ? ACT_PASS : act_g0;
      early_q[0]         <= early_g0;
      early_invalid_q[0] <= early_invalid_g0;
      sign_q[0]          <= act_x_g0[31];
      x_q[0]             <= act_x_g0;
      c0_q[0]            <= tab_c0;
      c1_q[0]            <= tab_c1;
      c2_g1              <= tab_c2;
      t_q[0]             <= x_fixed[20:0];
      for (int i = 1; i < DEPTH; i++) begin
        act_q[i]           <= act_q[i-1];
        early_q[i]         <= early_q[i-1];
        early_invalid_q[i] <= early_invalid_q[i-1];
        sign_q[i]          <= sign_q[i-1];
      end
      for (int i = 1; i < 6; i++) begin
        x_q[i] <= x_q[i-1];
      end
      for (int i = 1; i < 4; i++) begin
        c0_q[i] <= c0_q[i-1];
      end
      for (int i = 1; i < 3; i++) begin
        t_q[i] <= t_q[i-1];
      end
      c1_q[1] <= c1_q[0];
    end
  end

  // Evaluate the quadratic by Horner steps. Each step multiplies by the two halves of t in
  // one stage and adds the halves with the coefficient, shifted up by FRAC, in the next, so
  // the floor of the step falls on the sum.
  always_ff @(posedge clk) begin
    if (advance) begin
      term1_hi_g2 <= c2_g1 * signed'({1'b0, t_q[0][20:T_SPLIT]});
      term1_lo_g2 <= c2_g1 * signed'({1'b0, t_q[0][T_SPLIT-1:0]});
    end
  end

  assign sum1 = (47'(term1_hi_g2) <<< T_SPLIT) + 47'(term1_lo_g2) +
      (47'(signed'({1'b0, c1_q[1]})) <<< FRAC);

  always_ff @(posedge clk) begin
    if (advance) begin
      p1_g3 <= 25'(sum1 >>> FRAC);
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      term2_hi_g4 <= p1_g3 * signed'({1'b0, t_q[2][20:T_SPLIT]});
      term2_lo_g4 <= p1_g3 * signed'({1'b0, t_q[2][T_SPLIT-1:0]});
    end
  end

  assign sum2 = (50'(term2_hi_g4) <<< T_SPLIT) + 50'(term2_lo_g4) +
      (50'(signed'({1'b0, c0_q[3]})) <<< FRAC);

  always_ff @(posedge clk) begin
    if (advance) begin
      p0_g5 <= 26'(sum2 >>> FRAC);
    end
  end

  // Clamp Phi to [0, 1]
  always_comb begin
    if (p0_g5 < 0) begin
      clamped = '0;
    end else if (p0_g5 > 26'sd8388608) begin
      clamped = 24'd8388608;
    end else begin
      clamped = 24'(p0_g5);
    end
  end

  // Mirror Phi for negative inputs. Phi goes to the multiply as an integer significand with
  // the exponent of 2^-23, which the multiply normalizes like a subnormal operand.
  assign phi = sign_q[4] ? (24'd8388608 - clamped) : clamped;

  always_ff @(posedge clk) begin
    if (advance) begin
      phi_g6 <= phi;
    end
  end

  // Multiply x by Phi
  dv_vec_fmul u_mul (
      .clk(clk),
      .advance(advance),
      .fmul_en_m0(1'b1),
      .fmul_a_m0(x_q[5]),
      .fmul_b_sign_m0(1'b0),
      .fmul_b_exp_m0(PHI_EXP),
      .fmul_b_sig_m0(phi_g6),
      .fmul_b_nan_m0(1'b0),
      .fmul_b_inf_m0(1'b0),
      .fmul_result_m4(product_g10),
      .fmul_flags_m4(product_flags_g10)
  );

  // Pick the result
  always_comb begin
    if (act_q[DEPTH-1] == ACT_GELU) begin
      act_result_g10 = product_g10;
      act_flags_g10  = product_flags_g10;
    end else begin
      act_result_g10 = early_q[DEPTH-1];
      act_flags_g10 = '{
          saturate: 1'b0,
          underflow: 1'b0,
          overflow: 1'b0,
          invalid: early_invalid_q[DEPTH-1]
      };
    end
  end

endmodule
