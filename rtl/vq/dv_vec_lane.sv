// Vector unit lane

module dv_vec_lane
  import dv_pkg::*;
  import dv_vq_pkg::*;
(
    input  logic             clk,
    input  logic             advance,
    input  logic             lane_scale_v0,
    input  logic             lane_bias_v4,
    input  logic             lane_residual_v9,
    input  logic             lane_relu_v14,
    input  logic             lane_gelu_v14,
    input  logic      [31:0] lane_x_v0,
    input  logic      [31:0] lane_mul_v0,
    input  logic      [31:0] lane_add_v0,
    input  logic      [31:0] lane_res_v0,
    output logic      [31:0] lane_y_v24,
    output dv_flags_t        lane_flags_v24
);

  localparam int unsigned MUL_DEPTH = 4;
  localparam int unsigned ADD_DEPTH = 5;
  localparam int unsigned ACT_DEPTH = 10;

  logic [31:0] bias_q[MUL_DEPTH];
  logic [31:0] res_q[MUL_DEPTH+ADD_DEPTH];
  logic [31:0] scaled_v4;
  dv_flags_t scaled_flags_v4;
  logic [31:0] biased_v9;
  dv_flags_t biased_flags_v9;
  logic [31:0] summed_v14;
  dv_flags_t summed_flags_v14;
  logic [31:0] act_v24;
  dv_flags_t act_flags_v24;
  dv_flags_t carry_v9[ADD_DEPTH];
  dv_flags_t carry_v14[ADD_DEPTH];
  dv_flags_t carry_v24[ACT_DEPTH];
  logic [7:0] mul_exp;
  logic mul_nan;
  logic mul_inf;

  // Delay operands to the stage that uses them
  always_ff @(posedge clk) begin
    if (advance) begin
      bias_q[0] <= lane_add_v0;
      res_q[0]  <= lane_res_v0;
      for (int i = 1; i < MUL_DEPTH; i++) begin
        bias_q[i] <= bias_q[i-1];
      end
      for (int i = 1; i < MUL_DEPTH + ADD_DEPTH; i++) begin
        res_q[i] <= res_q[i-1];
      end
    end
  end

  // Per-channel scale
  assign mul_exp = (lane_mul_v0[30:23] == '0) ? 8'd1 : lane_mul_v0[30:23];
  assign mul_nan = (lane_mul_v0[30:23] == 8'hFF) && (lane_mul_v0[22:0] != '0);
  assign mul_inf = (lane_mul_v0[30:23] == 8'hFF) && (lane_mul_v0[22:0] == '0);

  dv_vec_fmul u_scale (
      .clk(clk),
      .advance(advance),
      .fmul_en_m0(lane_scale_v0),
      .fmul_a_m0(lane_x_v0),
      .fmul_b_sign_m0(lane_mul_v0[31]),
      .fmul_b_exp_m0(mul_exp),
      .fmul_b_sig_m0({(lane_mul_v0[30:23] != '0), lane_mul_v0[22:0]}),
      .fmul_b_nan_m0(mul_nan),
      .fmul_b_inf_m0(mul_inf),
      .fmul_result_m4(scaled_v4),
      .fmul_flags_m4(scaled_flags_v4)
  );

  // Per-channel bias
  dv_vec_fadd u_bias (
      .clk(clk),
      .advance(advance),
      .fadd_en_a0(lane_bias_v4),
      .fadd_a_a0(scaled_v4),
      .fadd_b_a0(bias_q[MUL_DEPTH-1]),
      .fadd_result_a5(biased_v9),
      .fadd_flags_a5(biased_flags_v9)
  );

  // Residual add
  dv_vec_fadd u_residual (
      .clk(clk),
      .advance(advance),
      .fadd_en_a0(lane_residual_v9),
      .fadd_a_a0(biased_v9),
      .fadd_b_a0(res_q[MUL_DEPTH+ADD_DEPTH-1]),
      .fadd_result_a5(summed_v14),
      .fadd_flags_a5(summed_flags_v14)
  );

  // Activation
  dv_vec_gelu u_act (
      .clk(clk),
      .advance(advance),
      .act_relu_g0(lane_relu_v14),
      .act_gelu_g0(lane_gelu_v14),
      .act_x_g0(summed_v14),
      .act_result_g10(act_v24),
      .act_flags_g10(act_flags_v24)
  );

  // Collect the flags of every operation
  always_ff @(posedge clk) begin
    if (advance) begin
      carry_v9[0] <= scaled_flags_v4;
      for (int i = 1; i < ADD_DEPTH; i++) begin
        carry_v9[i] <= carry_v9[i-1];
      end
      carry_v14[0] <= carry_v9[ADD_DEPTH-1] | biased_flags_v9;
      for (int i = 1; i < ADD_DEPTH; i++) begin
        carry_v14[i] <= carry_v14[i-1];
      end
      carry_v24[0] <= carry_v14[ADD_DEPTH-1] | summed_flags_v14;
      for (int i = 1; i < ACT_DEPTH; i++) begin
        carry_v24[i] <= carry_v24[i-1];
      end
    end
  end

  assign lane_y_v24 = act_v24;
  assign lane_flags_v24 = carry_v24[ACT_DEPTH-1] | act_flags_v24;

endmodule
