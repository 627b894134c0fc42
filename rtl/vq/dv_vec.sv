// Vector unit, 16 FP32 lanes

module dv_vec
  import dv_pkg::*;
  import dv_vq_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    advance,
    input  logic                    flush,
    input  logic                    vec_param_s0,
    input  logic                    vec_valid_s0,
    input  logic        [     31:0] vec_a_s0       [LANES],
    input  logic        [     31:0] vec_b_s0       [LANES],
    input  logic        [LANES-1:0] vec_lanes_s0,
    input  dv_vq_vtag_t             vec_tag_s0,
    output dv_vq_out_t              vec_out,
    output logic                    vec_empty,
    output logic                    vec_quant_clear
);

  localparam int unsigned DEPTH = VEC_DEPTH;
  localparam int unsigned EARLY = VEC_DEPTH - QUANT_OUT_MIN;

  // Scale and bias of the current stripe
  logic        [              31:0] stripe_scale_q[LANES];
  logic        [              31:0] stripe_bias_q [LANES];

  // Row entering the lanes
  logic        [              31:0] x_v0          [LANES];
  logic        [              31:0] res_v0        [LANES];
  logic        [              31:0] scale_v0      [LANES];
  logic        [              31:0] bias_v0       [LANES];

  // Tags along the lanes
  logic        [         DEPTH-1:0] valid_q;
  dv_vq_vtag_t                      tag_q         [DEPTH];
  logic        [         LANES-1:0] lanes_q       [DEPTH];

  logic        [              31:0] y_v24         [LANES];
  dv_flags_t                        flags_v24     [LANES];
  dv_flags_t                        flags_any;
  // The operation enables are used inside the lanes, not at the output
  /* verilator lint_off UNUSEDSIGNAL */
  dv_vq_vtag_t                      tag_out;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [         LANES-1:0] lanes_out;
  logic        [    SPM_WORD_W-1:0] word_lo;
  logic        [    SPM_WORD_W-1:0] word_hi;
  logic        [SPM_WORD_BYTES-1:0] mask_lo;
  logic        [SPM_WORD_BYTES-1:0] mask_hi;

  // Load the stripe parameters
  always_ff @(posedge clk) begin
    if (vec_param_s0) begin
      stripe_scale_q <= vec_a_s0;
      stripe_bias_q  <= vec_b_s0;
    end
  end

  // Register the row with its parameters
  always_ff @(posedge clk) begin
    if (advance && vec_valid_s0) begin
      x_v0     <= vec_a_s0;
      res_v0   <= vec_b_s0;
      scale_v0 <= stripe_scale_q;
      bias_v0  <= stripe_bias_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (flush) begin
      valid_q <= '0;
    end else if (advance) begin
      valid_q <= {valid_q[DEPTH-2:0], vec_valid_s0};
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      tag_q[0]   <= vec_tag_s0;
      lanes_q[0] <= vec_lanes_s0;
      for (int i = 1; i < DEPTH; i++) begin
        tag_q[i]   <= tag_q[i-1];
        lanes_q[i] <= lanes_q[i-1];
      end
    end
  end

  // Lanes
  for (genvar l = 0; l < LANES; l++) begin : g_lane
    dv_vec_lane u_lane (
        .clk(clk),
        .advance(advance),
        .lane_scale_v0(tag_q[0].ops.scale),
        .lane_bias_v4(tag_q[4].ops.bias),
        .lane_residual_v9(tag_q[9].ops.residual),
        .lane_relu_v14(tag_q[14].ops.relu),
        .lane_gelu_v14(tag_q[14].ops.gelu),
        .lane_x_v0(x_v0[l]),
        .lane_mul_v0(scale_v0[l]),
        .lane_add_v0(bias_v0[l]),
        .lane_res_v0(res_v0[l]),
        .lane_y_v24(y_v24[l]),
        .lane_flags_v24(flags_v24[l])
    );
  end

  // Build the two result words
  assign tag_out   = tag_q[DEPTH-1];
  assign lanes_out = lanes_q[DEPTH-1];

  always_comb begin
    flags_any = '0;
    for (int l = 0; l < LANES; l++) begin
      if (lanes_out[l]) begin
        flags_any = flags_any | flags_v24[l];
      end
    end
    for (int l = 0; l < 8; l++) begin
      word_lo[32*l+:32] = y_v24[l];
      word_hi[32*l+:32] = y_v24[l+8];
      mask_lo[4*l+:4]   = {4{lanes_out[l]}};
      mask_hi[4*l+:4]   = {4{lanes_out[l+8]}};
    end
  end

  always_comb begin
    vec_out = '0;
    if (advance && valid_q[DEPTH-1]) begin
      vec_out.wr0_valid = 1'b1;
      vec_out.wr0 = '{seq: tag_out.seq, addr: tag_out.dst_word, mask: mask_lo, data: word_lo};
      vec_out.wr1_valid = (mask_hi != '0);
      vec_out.wr1 = '{
          seq: tag_out.seq,
          addr: tag_out.dst_word + 1'b1,
          mask: mask_hi,
          data: word_hi
      };
      vec_out.end_valid = tag_out.desc_last;
      vec_out.end_seq = tag_out.seq;
      vec_out.flag_valid = 1'b1;
      vec_out.flag_seq = tag_out.seq;
      vec_out.flags = flags_any;
    end
  end

  assign vec_empty = (valid_q == '0);

  // Rows in the last stages write before a QUANT entering now can
  assign vec_quant_clear = (valid_q[EARLY-1:0] == '0);

endmodule
