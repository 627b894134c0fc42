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
  localparam int unsigned T_W = 21;
  localparam int unsigned P1_W = 22;
  localparam int unsigned P0_W = 24;
  localparam int unsigned SUM1_W = FRAC + P1_W;
  localparam int unsigned SUM2_W = FRAC + P0_W;
  localparam logic [7:0] PHI_EXP = 8'd127;

  typedef enum logic [1:0] {
    ACT_PASS = 2'd0,
    ACT_RELU = 2'd1,
    ACT_GELU = 2'd2
  } dv_act_e;

  // Input classification
  logic      [       7:0] x_exp;
  logic                   x_nan;
  logic                   x_large;
  logic      [      25:0] x_fixed;
  logic      [       7:0] x_rshift;
  dv_act_e                act_g0;
  logic      [      31:0] early_g0;
  logic                   early_invalid_g0;
  logic      [      23:0] tab_c0;
  logic      [      22:0] tab_c1;
  logic      [      19:0] tab_c2_neg;

  // Side path that skips the polynomial
  dv_act_e                act_q             [DEPTH];
  logic      [      31:0] early_q           [DEPTH];
  logic                   early_invalid_q   [DEPTH];
  logic                   sign_q            [DEPTH];

  logic      [      31:0] x_q               [    6];

  // Coefficients and position, delayed to the stage that adds each
  logic      [      23:0] c0_q              [    4];
  logic      [      22:0] c1_q              [    2];
  logic      [      20:0] t_q               [    3];
  logic      [      19:0] c2_neg_g1;

  logic      [SUM1_W-1:0] term1_rows        [  T_W];
  logic      [SUM1_W-1:0] term1_sum;
  logic      [SUM1_W-1:0] term1_carry;
  logic      [SUM1_W-1:0] term1_sum_g2;
  logic      [SUM1_W-1:0] term1_carry_g2;
  // The fraction bits below FRAC are dropped by the floor of each step
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [SUM1_W-1:0] sum1;
  logic      [SUM2_W-1:0] sum2;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [  P1_W-1:0] p1_g3;
  logic      [SUM2_W-1:0] term2_rows        [  T_W];
  logic      [SUM2_W-1:0] term2_sum;
  logic      [SUM2_W-1:0] term2_carry;
  logic      [SUM2_W-1:0] term2_sum_g4;
  logic      [SUM2_W-1:0] term2_carry_g4;
  logic      [  P0_W-1:0] p0_g5;
  logic      [      23:0] phi;
  logic      [      23:0] phi_g6;

  logic      [      31:0] product_g10;
  dv_flags_t              product_flags_g10;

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
      .coef0(tab_c0),
      .coef1(tab_c1),
      .coef2_neg(tab_c2_neg)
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
      c2_neg_g1          <= tab_c2_neg;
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

  // Evaluate the quadratic by Horner steps. Each step reduces the partial products of a
  // coefficient and t to a sum and a carry row in one stage and adds them with the next
  // coefficient, shifted up by FRAC, in the next, so the floor of the step falls on the sum.
  // C2 is never positive and comes from the table negated. Over the whole input range p1
  // lies in [0, 2^22) and p0 in [2^22, 2^23], which the table generator checks for every
  // input, so the sums need no sign and p0 no clamp.
  always_comb begin
    for (int row = 0; row < T_W; row++) begin
      term1_rows[row] = t_q[0][row] ? (SUM1_W'(c2_neg_g1) << row) : '0;
    end
  end

  dv_vec_csa #(
      .ROWS (T_W),
      .WIDTH(SUM1_W)
  ) u_term1 (
      .csa_rows (term1_rows),
      .csa_sum  (term1_sum),
      .csa_carry(term1_carry)
  );

  always_ff @(posedge clk) begin
    if (advance) begin
      term1_sum_g2   <= term1_sum;
      term1_carry_g2 <= term1_carry;
    end
  end

  // Subtract the product of -C2 and t as the complements of its rows plus two. The two goes
  // into the empty low bits of the shifted C1.
  assign sum1 = ((SUM1_W'(c1_q[1]) << FRAC) | SUM1_W'(2)) + ~term1_sum_g2 + ~term1_carry_g2;

  always_ff @(posedge clk) begin
    if (advance) begin
      p1_g3 <= sum1[FRAC+:P1_W];
    end
  end

  always_comb begin
    for (int row = 0; row < T_W; row++) begin
      term2_rows[row] = t_q[2][row] ? (SUM2_W'(p1_g3) << row) : '0;
    end
  end

  dv_vec_csa #(
      .ROWS (T_W),
      .WIDTH(SUM2_W)
  ) u_term2 (
      .csa_rows (term2_rows),
      .csa_sum  (term2_sum),
      .csa_carry(term2_carry)
  );

  always_ff @(posedge clk) begin
    if (advance) begin
      term2_sum_g4   <= term2_sum;
      term2_carry_g4 <= term2_carry;
    end
  end

  assign sum2 = term2_sum_g4 + term2_carry_g4 + (SUM2_W'(c0_q[3]) << FRAC);

  always_ff @(posedge clk) begin
    if (advance) begin
      p0_g5 <= sum2[FRAC+:P0_W];
    end
  end

  // Mirror Phi for negative inputs. Phi goes to the multiply as an integer significand with
  // the exponent of 2^-23, which the multiply normalizes like a subnormal operand.
  assign phi = sign_q[4] ? (24'd8388608 - p0_g5) : p0_g5;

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
