// Vector unit, 16 FP32 lanes

module dv_vec
  import dv_pkg::*;
  import dv_vq_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            advance,
    input  logic                            flush,
    input  logic                            vec_param_s0,
    input  logic                            vec_valid_s0,
    input  logic        [             31:0] vec_a_s0             [   LANES],
    input  logic        [             31:0] vec_b_s0             [   LANES],
    input  logic        [        LANES-1:0] vec_lanes_s0,
    input  dv_vq_vtag_t                     vec_tag_s0,
    input  logic        [     RD_PORTS-1:0] vec_factor_fill_valid,
    input  logic        [FACTOR_SLOT_W-1:0] vec_factor_fill_slot [RD_PORTS],
    input  logic        [   SPM_WORD_W-1:0] vec_factor_fill_word [RD_PORTS],
    output logic                            vec_factor_ready,
    output logic                            vec_factor_free,
    output dv_vq_out_t                      vec_out,
    output logic                            vec_empty,
    output logic                            vec_quant_clear
);

  localparam int unsigned FRONT = ROWSCALE_DEPTH;
  localparam int unsigned DEPTH = VEC_DEPTH + ROWSCALE_DEPTH;
  localparam int unsigned EARLY = DEPTH - QUANT_OUT_MIN;

  // Scale and bias of the current stripe
  logic        [              31:0] stripe_scale_q [       LANES];
  logic        [              31:0] stripe_bias_q  [       LANES];

  // Row factor words, one per slot
  logic        [    SPM_WORD_W-1:0] factor_q       [FACTOR_SLOTS];
  logic        [  FACTOR_SLOTS-1:0] factor_valid_q;
  logic        [  FACTOR_SLOTS-1:0] factor_fill;
  logic        [  FACTOR_SLOTS-1:0] factor_clear;
  logic        [    SPM_WORD_W-1:0] factor_word_s0;
  logic        [              31:0] factor_s0;

  // Entry: a row with the row scale enters at stage 0, any other row at stage FRONT unless
  // rows of the stages before it would then come out behind it
  logic                             long_s0;
  logic                             enter_long;
  logic                             enter_short;

  // Row entering the row scale
  logic        [              31:0] x_v0           [       LANES];
  logic        [              31:0] factor_v0;

  // Operands of the later stages, carried past the row scale
  logic        [              31:0] front_res_q    [       FRONT] [LANES];
  logic        [              31:0] front_scale_q  [       FRONT] [LANES];
  logic        [              31:0] front_bias_q   [       FRONT] [LANES];

  // Row after the row scale
  logic                             short_v4;
  logic        [              31:0] x_v4           [       LANES];
  logic        [              31:0] res_v4         [       LANES];
  logic        [              31:0] scale_v4       [       LANES];
  logic        [              31:0] bias_v4        [       LANES];

  // Tags along the lanes
  logic        [         DEPTH-1:0] valid_q;
  dv_vq_vtag_t                      tag_q          [       DEPTH];
  logic        [         LANES-1:0] lanes_q        [       DEPTH];

  logic        [              31:0] y_v28          [       LANES];
  dv_flags_t                        flags_v28      [       LANES];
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

  // Fill factor slots from the read ports, each slot from at most one port
  always_comb begin
    factor_fill = '0;
    for (int s = 0; s < FACTOR_SLOTS; s++) begin
      for (int p = 0; p < RD_PORTS; p++) begin
        if (vec_factor_fill_valid[p] && (vec_factor_fill_slot[p] == FACTOR_SLOT_W'(s))) begin
          factor_fill[s] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < RD_PORTS; p++) begin
      if (vec_factor_fill_valid[p]) begin
        factor_q[vec_factor_fill_slot[p]] <= vec_factor_fill_word[p];
      end
    end
  end

  // Free a slot when the last row of its window enters
  assign vec_factor_free = advance && vec_valid_s0 && vec_tag_s0.rowscale && vec_tag_s0.factor_last;

  always_comb begin
    for (int s = 0; s < FACTOR_SLOTS; s++) begin
      factor_clear[s] = vec_factor_free && (vec_tag_s0.factor_slot == FACTOR_SLOT_W'(s));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      factor_valid_q <= '0;
    end else if (flush) begin
      factor_valid_q <= '0;
    end else begin
      factor_valid_q <= (factor_valid_q | factor_fill) & ~factor_clear;
    end
  end

  // A row can take its factor word in the cycle it arrives
  always_comb begin
    factor_word_s0 = factor_q[vec_tag_s0.factor_slot];
    for (int p = 0; p < RD_PORTS; p++) begin
      if (vec_factor_fill_valid[p] && (vec_factor_fill_slot[p] == vec_tag_s0.factor_slot)) begin
        factor_word_s0 = vec_factor_fill_word[p];
      end
    end
  end

  assign factor_s0 = factor_word_s0[32*vec_tag_s0.factor_lane+:32];
  assign vec_factor_ready = !vec_tag_s0.rowscale || factor_valid_q[vec_tag_s0.factor_slot] ||
      factor_fill[vec_tag_s0.factor_slot];

  assign long_s0 = vec_tag_s0.rowscale || (valid_q[FRONT-1:0] != '0);
  assign enter_long = advance && vec_valid_s0 && long_s0;
  assign enter_short = advance && vec_valid_s0 && !long_s0;

  // Register a row that takes the row scale, with the operands of its later stages
  always_ff @(posedge clk) begin
    if (enter_long) begin
      x_v0 <= vec_a_s0;
      factor_v0 <= factor_s0;
      front_res_q[0] <= vec_b_s0;
      front_scale_q[0] <= stripe_scale_q;
      front_bias_q[0] <= stripe_bias_q;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      for (int i = 1; i < FRONT; i++) begin
        front_res_q[i]   <= front_res_q[i-1];
        front_scale_q[i] <= front_scale_q[i-1];
        front_bias_q[i]  <= front_bias_q[i-1];
      end
    end
  end

  // Register a row that skips the row scale, or take the operands of one that leaves it
  always_ff @(posedge clk) begin
    if (enter_short) begin
      x_v4 <= vec_a_s0;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      short_v4 <= enter_short;
      if (enter_short) begin
        res_v4   <= vec_b_s0;
        scale_v4 <= stripe_scale_q;
        bias_v4  <= stripe_bias_q;
      end else begin
        res_v4   <= front_res_q[FRONT-1];
        scale_v4 <= front_scale_q[FRONT-1];
        bias_v4  <= front_bias_q[FRONT-1];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (flush) begin
      valid_q <= '0;
    end else if (advance) begin
      valid_q <= {valid_q[DEPTH-2:0], enter_long};
      valid_q[FRONT] <= valid_q[FRONT-1] || enter_short;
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
      if (enter_short) begin
        tag_q[FRONT]   <= vec_tag_s0;
        lanes_q[FRONT] <= vec_lanes_s0;
      end
    end
  end

  // Lanes
  for (genvar l = 0; l < LANES; l++) begin : g_lane
    dv_vec_lane u_lane (
        .clk(clk),
        .advance(advance),
        .lane_rowscale_v0(tag_q[0].rowscale),
        .lane_x_v0(x_v0[l]),
        .lane_factor_v0(factor_v0),
        .lane_short_v4(short_v4),
        .lane_x_v4(x_v4[l]),
        .lane_scale_v4(tag_q[4].ops.scale),
        .lane_bias_v8(tag_q[8].ops.bias),
        .lane_residual_v13(tag_q[13].ops.residual),
        .lane_relu_v18(tag_q[18].ops.relu),
        .lane_gelu_v18(tag_q[18].ops.gelu),
        .lane_mul_v4(scale_v4[l]),
        .lane_add_v4(bias_v4[l]),
        .lane_res_v4(res_v4[l]),
        .lane_y_v28(y_v28[l]),
        .lane_flags_v28(flags_v28[l])
    );
  end

  // Build the two result words
  assign tag_out   = tag_q[DEPTH-1];
  assign lanes_out = lanes_q[DEPTH-1];

  always_comb begin
    flags_any = '0;
    for (int l = 0; l < LANES; l++) begin
      if (lanes_out[l]) begin
        flags_any = flags_any | flags_v28[l];
      end
    end
    for (int l = 0; l < 8; l++) begin
      word_lo[32*l+:32] = y_v28[l];
      word_hi[32*l+:32] = y_v28[l+8];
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
