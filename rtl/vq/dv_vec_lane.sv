// Vector unit lane

module dv_vec_lane
  import dv_pkg::*;
  import dv_vq_pkg::*;
(
    input  logic             clk,
    input  logic             advance,
    input  logic             lane_rowscale_v0,
    input  logic      [31:0] lane_x_v0,
    input  logic      [31:0] lane_factor_v0,
    input  logic             lane_short_v4,
    input  logic      [31:0] lane_x_v4,
    input  logic             lane_scale_v4,
    input  logic             lane_bias_v8,
    input  logic             lane_residual_v13,
    input  logic             lane_relu_v18,
    input  logic             lane_gelu_v18,
    input  logic      [31:0] lane_mul_v4,
    input  logic      [31:0] lane_add_v4,
    input  logic      [31:0] lane_res_v4,
    output logic      [31:0] lane_y_v28,
    output dv_flags_t        lane_flags_v28
);

  localparam int unsigned MUL_DEPTH = 4;
  localparam int unsigned ADD_DEPTH = 5;
  localparam int unsigned ACT_DEPTH = 10;

  logic [31:0] bias_q[MUL_DEPTH];
  logic [31:0] res_q[MUL_DEPTH+ADD_DEPTH];
  logic [31:0] rowscaled_v4;
  dv_flags_t rowscaled_flags_v4;
  logic [31:0] x_v4;
  dv_flags_t front_flags_v4;
  logic [31:0] scaled_v8;
  dv_flags_t scaled_flags_v8;
  logic [31:0] biased_v13;
  dv_flags_t biased_flags_v13;
  logic [31:0] summed_v18;
  dv_flags_t summed_flags_v18;
  logic [31:0] act_v28;
  dv_flags_t act_flags_v28;
  dv_flags_t carry_v8[MUL_DEPTH];
  dv_flags_t carry_v13[ADD_DEPTH];
  dv_flags_t carry_v18[ADD_DEPTH];
  dv_flags_t carry_v28[ACT_DEPTH];
  logic [7:0] factor_exp;
  logic factor_nan;
  logic factor_inf;
  logic [7:0] mul_exp;
  logic mul_nan;
  logic mul_inf;

  // Delay operands to the stage that uses them
  always_ff @(posedge clk) begin
    if (advance) begin
      bias_q[0] <= lane_add_v4;
      res_q[0]  <= lane_res_v4;
      for (int i = 1; i < MUL_DEPTH; i++) begin
        bias_q[i] <= bias_q[i-1];
      end
      for (int i = 1; i < MUL_DEPTH + ADD_DEPTH; i++) begin
        res_q[i] <= res_q[i-1];
      end
    end
  end

  // Row scale
  assign factor_exp = (lane_factor_v0[30:23] == '0) ? 8'd1 : lane_factor_v0[30:23];
  assign factor_nan = (lane_factor_v0[30:23] == 8'hFF) && (lane_factor_v0[22:0] != '0);
  assign factor_inf = (lane_factor_v0[30:23] == 8'hFF) && (lane_factor_v0[22:0] == '0);

  dv_vec_fmul u_rowscale (
      .clk(clk),
      .advance(advance),
      .fmul_en_m0(lane_rowscale_v0),
      .fmul_a_m0(lane_x_v0),
      .fmul_b_sign_m0(lane_factor_v0[31]),
      .fmul_b_exp_m0(factor_exp),
      .fmul_b_sig_m0({(lane_factor_v0[30:23] != '0), lane_factor_v0[22:0]}),
      .fmul_b_nan_m0(factor_nan),
      .fmul_b_inf_m0(factor_inf),
      .fmul_result_m4(rowscaled_v4),
      .fmul_flags_m4(rowscaled_flags_v4)
  );

  // A row that skipped the row scale joins here
  assign x_v4 = lane_short_v4 ? lane_x_v4 : rowscaled_v4;
  assign front_flags_v4 = lane_short_v4 ? '0 : rowscaled_flags_v4;

  // Per-channel scale
  assign mul_exp = (lane_mul_v4[30:23] == '0) ? 8'd1 : lane_mul_v4[30:23];
  assign mul_nan = (lane_mul_v4[30:23] == 8'hFF) && (lane_mul_v4[22:0] != '0);
  assign mul_inf = (lane_mul_v4[30:23] == 8'hFF) && (lane_mul_v4[22:0] == '0);

  dv_vec_fmul u_scale (
      .clk(clk),
      .advance(advance),
      .fmul_en_m0(lane_scale_v4),
      .fmul_a_m0(x_v4),
      .fmul_b_sign_m0(lane_mul_v4[31]),
      .fmul_b_exp_m0(mul_exp),
      .fmul_b_sig_m0({(lane_mul_v4[30:23] != '0), lane_mul_v4[22:0]}),
      .fmul_b_nan_m0(mul_nan),
      .fmul_b_inf_m0(mul_inf),
      .fmul_result_m4(scaled_v8),
      .fmul_flags_m4(scaled_flags_v8)
  );

  // Per-channel bias
  dv_vec_fadd u_bias (
      .clk(clk),
      .advance(advance),
      .fadd_en_a0(lane_bias_v8),
      .fadd_a_a0(scaled_v8),
      .fadd_b_a0(bias_q[MUL_DEPTH-1]),
      .fadd_result_a5(biased_v13),
      .fadd_flags_a5(biased_flags_v13)
  );

  // Residual add
  dv_vec_fadd u_residual (
      .clk(clk),
      .advance(advance),
      .fadd_en_a0(lane_residual_v13),
      .fadd_a_a0(biased_v13),
      .fadd_b_a0(res_q[MUL_DEPTH+ADD_DEPTH-1]),
      .fadd_result_a5(summed_v18),
      .fadd_flags_a5(summed_flags_v18)
  );

  // Activation
  dv_vec_gelu u_act (
      .clk(clk),
      .advance(advance),
      .act_relu_g0(lane_relu_v18),
      .act_gelu_g0(lane_gelu_v18),
      .act_x_g0(summed_v18),
      .act_result_g10(act_v28),
      .act_flags_g10(act_flags_v28)
  );

  // Collect the flags of every operation
  always_ff @(posedge clk) begin
    if (advance) begin
      carry_v8[0] <= front_flags_v4;
      for (int i = 1; i < MUL_DEPTH; i++) begin
        carry_v8[i] <= carry_v8[i-1];
      end
      carry_v13[0] <= carry_v8[MUL_DEPTH-1] | scaled_flags_v8;
      for (int i = 1; i < ADD_DEPTH; i++) begin
        carry_v13[i] <= carry_v13[i-1];
      end
      carry_v18[0] <= carry_v13[ADD_DEPTH-1] | biased_flags_v13;
      for (int i = 1; i < ADD_DEPTH; i++) begin
        carry_v18[i] <= carry_v18[i-1];
      end
      carry_v28[0] <= carry_v18[ADD_DEPTH-1] | summed_flags_v18;
      for (int i = 1; i < ACT_DEPTH; i++) begin
        carry_v28[i] <= carry_v28[i-1];
      end
    end
  end

  assign lane_y_v28 = act_v28;
  assign lane_flags_v28 = carry_v28[ACT_DEPTH-1] | act_flags_v28;

endmodule
