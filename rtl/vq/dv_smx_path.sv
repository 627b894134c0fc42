// Softmax element path, 16 lanes

module dv_smx_path
  import dv_smx_pkg::*;
#(
    parameter int unsigned TAG_W = 8
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          enable,
    input  logic                          path_valid_p0,
    input  logic                          path_pass_p0,
    input  logic          [         31:0] path_score_p0  [SMX_LANES],
    input  logic          [SMX_LANES-1:0] path_masked_p0,
    input  dv_smx_const_t                 path_c_p0,
    input  dv_smx_max_t                   path_max_p0,
    input  logic          [         31:0] path_recip_p0,
    input  logic                          path_norm_p0,
    input  logic                          path_row_nan_p0,
    input  logic          [    TAG_W-1:0] path_tag_p0,
    output logic                          path_valid_p15,
    output logic                          path_pass_p15,
    output logic          [    TAG_W-1:0] path_tag_p15,
    output dv_smx_pair_t                  path_pair_p15,
    output logic          [         31:0] path_result_p15[SMX_LANES]
);

  localparam int unsigned LANES = SMX_LANES;
  localparam int unsigned DEPTH = PATH_LAT;
  localparam int unsigned FRAC = Y_FRAC;
  localparam int unsigned N_W = T_W - FRAC;
  localparam int unsigned EXP_W = 11;
  // Stages of the path: scores, maximum, T, powers, then sums or products
  localparam int unsigned Y_STAGE = SCORE_LAT;
  localparam int unsigned MAX_STAGE = Y_STAGE + 2;
  localparam int unsigned T_STAGE = MAX_STAGE + 1;
  localparam int unsigned POW_STAGE = T_STAGE + POW2_LAT;
  // A term is floor(P * 2^(n + 17)), at most 41 bits
  localparam int unsigned TERM_W = POW_W + 17;
  localparam int unsigned TERM_SHIFT_MAX = TERM_W - 1;
  localparam int unsigned PROD_W = 2 * POW_W;
  localparam logic [31:0] FP32_ONE = 32'h3F80_0000;
  localparam logic [31:0] FP32_QNAN = 32'h7FC0_0000;
  // D * 2^-40 with its top bit at 44 has the biased exponent 131
  localparam logic [7:0] SUM_EXP_TOP = 8'd131;
  localparam logic signed [9:0] RECIP_SUB_EXP = -10'sd126;
  localparam logic signed [9:0] FP32_BIAS = 10'sd127;
  localparam logic signed [EXP_W-1:0] SHIFT_OUT = -11'sd63;

  if (PATH_LAT != POW_STAGE + 4) begin : g_latency_check
    $error("PATH_LAT does not match the stages of dv_smx_path");
  end

  typedef struct packed {
    logic              pass;
    logic              row_nan;
    dv_smx_max_t       row_max;
    logic              recip_sign;
    logic              recip_zero;
    logic [POW_W-1:0]  recip_sig;
    logic signed [9:0] recip_exp;
    logic [TAG_W-1:0]  tag;
  } side_t;

  typedef struct packed {
    logic                  valid;
    logic signed [M_W-1:0] value;
  } candidate_t;

  // Count leading zeros of a significand, 24 when it is zero
  function automatic logic [4:0] lead_zeros(logic [23:0] value);
    logic [31:0] word;
    logic [ 4:0] count;
    word = {value, 8'hFF};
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

  // Larger of two maximum candidates
  function automatic candidate_t larger(candidate_t a, candidate_t b);
    return (a.valid && (!b.valid || (a.value >= b.value))) ? a : b;
  endfunction

  // Row side information
  logic          [      31:0] recip;
  logic          [ POW_W-1:0] recip_sig;
  logic          [       4:0] recip_shift;
  side_t                      side_p0;
  logic          [   DEPTH:1] valid_q;
  side_t                      side_q           [          1:DEPTH];

  // Scores
  // Each lane carries its own valid and tag, which the checker compares with the path's
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [ LANES-1:0] lane_valid_p4;
  logic          [ LANES-1:0] lane_tag_p4;
  logic          [ LANES-1:0] lane_valid_p11;
  logic          [ LANES-1:0] lane_tag_p11;
  /* verilator lint_on UNUSEDSIGNAL */
  dv_smx_score_t              score_p4         [            LANES];

  // Chunk maximum
  candidate_t                 ceiling          [            LANES];
  candidate_t                 level1           [          LANES/2];
  candidate_t                 level2           [          LANES/4];
  candidate_t                 level3           [          LANES/8];
  candidate_t                 top;
  candidate_t                 cand_p5          [          LANES/4];
  logic                       any_nan;
  logic                       any_pos_inf;
  logic                       any_nan_p5;
  logic                       any_pos_inf_p5;
  dv_smx_score_t              score_p5         [            LANES];
  dv_smx_max_t                chunk_q          [MAX_STAGE:DEPTH-1];
  dv_smx_score_t              score_p6         [            LANES];
  dv_smx_class_e              class_q          [MAX_STAGE:DEPTH-1] [LANES];

  // Powers
  logic signed   [   M_W-1:0] reference;
  logic signed   [   N_W-1:0] n_p7             [            LANES];
  logic signed   [   T_W-1:0] t_p7             [            LANES];
  logic          [ LANES-1:0] zero_p7;
  dv_smx_pow_t                pow_p11          [            LANES];

  // Chunk sum
  logic signed   [ EXP_W-1:0] term_shift       [            LANES];
  logic          [ SUM_W-1:0] terms            [            LANES];
  logic          [ SUM_W-1:0] terms_sum;
  logic          [ SUM_W-1:0] terms_carry;
  logic          [ SUM_W-1:0] sum_p12;
  logic          [ SUM_W-1:0] carry_p12;
  logic          [ SUM_W-1:0] total_p13;
  logic          [       2:0] total_shift;
  logic          [ SUM_W-1:0] total_frame;
  logic          [ POW_W-1:0] total_mant_p14;
  logic                       total_guard_p14;
  logic                       total_sticky_p14;
  logic          [       7:0] total_exp_p14;
  logic                       total_round;
  logic          [      30:0] total_packed;
  dv_smx_pair_t               pair;

  // Scaled powers
  logic          [PROD_W-1:0] prod_rows        [            LANES] [POW_W];
  logic          [PROD_W-1:0] prod_sum         [            LANES];
  logic          [PROD_W-1:0] prod_carry       [            LANES];
  logic          [PROD_W-1:0] prod_sum_p12     [            LANES];
  logic          [PROD_W-1:0] prod_carry_p12   [            LANES];
  logic signed   [ EXP_W-1:0] exp_p12          [            LANES];
  logic                       zero_p12         [            LANES];
  logic          [PROD_W-1:0] prod_p13         [            LANES];
  logic signed   [ EXP_W-1:0] exp_p13          [            LANES];
  logic signed   [ EXP_W-1:0] exp_top          [            LANES];
  logic                       zero_p13         [            LANES];
  logic          [PROD_W-1:0] frame            [            LANES];
  logic          [      63:0] lost_mask        [            LANES];
  logic          [       5:0] right_shift      [            LANES];
  logic                       tiny             [            LANES];
  logic          [ POW_W-1:0] mant_p14         [            LANES];
  logic                       guard_p14        [            LANES];
  logic                       sticky_p14       [            LANES];
  logic          [       7:0] base_p14         [            LANES];
  logic                       zero_p14         [            LANES];
  logic                       round_up         [            LANES];
  logic          [      30:0] packed_sum       [            LANES];
  logic          [      31:0] result           [            LANES];

  // Normalize the reciprocal. Without norm the product is taken with 1.0, which leaves the
  // power as it is and rounds it once.
  assign recip = path_norm_p0 ? path_recip_p0 : FP32_ONE;
  assign recip_sig = {(recip[30:23] != '0), recip[22:0]};
  assign recip_shift = lead_zeros(recip_sig);

  always_comb begin
    side_p0.pass = path_pass_p0;
    side_p0.row_nan = path_row_nan_p0;
    side_p0.row_max = path_max_p0;
    side_p0.recip_sign = recip[31];
    side_p0.recip_zero = (recip[30:0] == '0);
    side_p0.recip_sig = recip_sig << recip_shift;
    side_p0.recip_exp = (recip[30:23] == '0) ?
        RECIP_SUB_EXP - signed'({5'b00000, recip_shift}) :
        signed'({2'b00, recip[30:23]}) - FP32_BIAS;
    side_p0.tag = path_tag_p0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (enable) begin
      valid_q <= {valid_q[DEPTH-1:1], path_valid_p0};
    end
  end

  always_ff @(posedge clk) begin
    if (enable) begin
      side_q[1] <= side_p0;
      for (int i = 2; i <= DEPTH; i++) begin
        side_q[i] <= side_q[i-1];
      end
    end
  end

  // Fixed-point scores
  for (genvar l = 0; l < LANES; l++) begin : g_score
    dv_smx_score #(
        .TAG_W(1)
    ) u_score (
        .clk            (clk),
        .rst_n          (rst_n),
        .enable         (enable),
        .score_valid_s0 (path_valid_p0),
        .score_x_s0     (path_score_p0[l]),
        .score_masked_s0(path_masked_p0[l]),
        .score_c_s0     (path_c_p0),
        .score_tag_s0   (1'b0),
        .score_valid_s4 (lane_valid_p4[l]),
        .score_y_s4     (score_p4[l]),
        .score_tag_s4   (lane_tag_p4[l])
    );
  end

  // Take the ceiling of each finite score first, which gives the same maximum as the
  // ceiling of the largest score and keeps the compares at 25 bits
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      ceiling[l].valid = (score_p4[l].cls == SMX_FINITE);
      ceiling[l].value = signed'({score_p4[l].y[Y_W-1], score_p4[l].y[Y_W-1:FRAC]}) +
          signed'({(M_W - 1)'(0), (score_p4[l].y[FRAC-1:0] != '0)});
    end
    for (int i = 0; i < LANES / 2; i++) begin
      level1[i] = larger(ceiling[2*i], ceiling[2*i+1]);
    end
    for (int i = 0; i < LANES / 4; i++) begin
      level2[i] = larger(level1[2*i], level1[2*i+1]);
    end
  end

  always_comb begin
    any_nan = 1'b0;
    any_pos_inf = 1'b0;
    for (int l = 0; l < LANES; l++) begin
      any_nan = any_nan || (score_p4[l].cls == SMX_NAN);
      any_pos_inf = any_pos_inf || (score_p4[l].cls == SMX_POS_INF);
    end
  end

  always_ff @(posedge clk) begin
    if (enable) begin
      cand_p5        <= level2;
      score_p5       <= score_p4;
      any_nan_p5     <= any_nan;
      any_pos_inf_p5 <= any_pos_inf;
    end
  end

  // Finish the maximum and classify the chunk
  always_comb begin
    for (int i = 0; i < LANES / 8; i++) begin
      level3[i] = larger(cand_p5[2*i], cand_p5[2*i+1]);
    end
    top = larger(level3[0], level3[1]);
  end

  always_ff @(posedge clk) begin
    if (enable) begin
      score_p6 <= score_p5;
      if (any_nan_p5) begin
        chunk_q[MAX_STAGE] <= '{cls: SMX_NAN, value: '0};
      end else if (any_pos_inf_p5) begin
        chunk_q[MAX_STAGE] <= '{cls: SMX_POS_INF, value: '0};
      end else if (!top.valid) begin
        chunk_q[MAX_STAGE] <= '{cls: SMX_NEG_INF, value: '0};
      end else begin
        chunk_q[MAX_STAGE] <= '{cls: SMX_FINITE, value: top.value};
      end
      for (int l = 0; l < LANES; l++) begin
        class_q[MAX_STAGE][l] <= score_p5[l].cls;
      end
      for (int i = MAX_STAGE + 1; i < DEPTH; i++) begin
        chunk_q[i] <= chunk_q[i-1];
        class_q[i] <= class_q[i-1];
      end
    end
  end

  // Form T against the chunk maximum or the row maximum. Its fraction is the score's own.
  assign reference = side_q[MAX_STAGE].pass ? side_q[MAX_STAGE].row_max.value : chunk_q[MAX_STAGE].value;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      n_p7[l] = signed'({{(N_W + FRAC - Y_W) {score_p6[l].y[Y_W-1]}}, score_p6[l].y[Y_W-1:FRAC]}) -
          signed'({{(N_W - M_W) {reference[M_W-1]}}, reference});
    end
  end

  always_ff @(posedge clk) begin
    if (enable) begin
      for (int l = 0; l < LANES; l++) begin
        t_p7[l]    <= {n_p7[l], score_p6[l].y[FRAC-1:0]};
        zero_p7[l] <= (score_p6[l].cls != SMX_FINITE);
      end
    end
  end

  // Powers of two
  for (genvar l = 0; l < LANES; l++) begin : g_pow2
    dv_smx_pow2 #(
        .TAG_W(1)
    ) u_pow2 (
        .clk          (clk),
        .rst_n        (rst_n),
        .enable       (enable),
        .pow2_valid_w0(valid_q[T_STAGE]),
        .pow2_zero_w0 (zero_p7[l]),
        .pow2_t_w0    (t_p7[l]),
        .pow2_tag_w0  (1'b0),
        .pow2_valid_w4(lane_valid_p11[l]),
        .pow2_pow_w4  (pow_p11[l]),
        .pow2_tag_w4  (lane_tag_p11[l])
    );
  end

  // Statistics pass: sum the terms floor(P * 2^(n + 17)) exactly
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      term_shift[l] = -signed'({pow_p11[l].exp[POW_EXP_W-1], pow_p11[l].exp});
      if (pow_p11[l].zero || (term_shift[l] > signed'(EXP_W'(TERM_SHIFT_MAX)))) begin
        terms[l] = '0;
      end else begin
        terms[l] = SUM_W'({pow_p11[l].sig, 17'd0} >> term_shift[l][5:0]);
      end
    end
  end

  dv_vec_csa #(
      .ROWS (LANES),
      .WIDTH(SUM_W)
  ) u_terms (
      .csa_rows (terms),
      .csa_sum  (terms_sum),
      .csa_carry(terms_carry)
  );

  always_ff @(posedge clk) begin
    if (enable) begin
      sum_p12   <= terms_sum;
      carry_p12 <= terms_carry;
    end
  end

  always_ff @(posedge clk) begin
    if (enable) begin
      total_p13 <= sum_p12 + carry_p12;
    end
  end

  // Normalize the sum. The largest score of a finite chunk gives a term of at least 2^39,
  // so the top bit lies between 39 and 44.
  always_comb begin
    casez (total_p13[SUM_W-1:SUM_W-6])
      6'b1?????: total_shift = 3'd0;
      6'b01????: total_shift = 3'd1;
      6'b001???: total_shift = 3'd2;
      6'b0001??: total_shift = 3'd3;
      6'b00001?: total_shift = 3'd4;
      default:   total_shift = 3'd5;
    endcase
  end

  assign total_frame = total_p13 << total_shift;

  always_ff @(posedge clk) begin
    if (enable) begin
      total_mant_p14   <= total_frame[SUM_W-1-:POW_W];
      total_guard_p14  <= total_frame[SUM_W-1-POW_W];
      total_sticky_p14 <= (total_frame[SUM_W-2-POW_W:0] != '0);
      total_exp_p14    <= SUM_EXP_TOP - 8'(total_shift);
    end
  end

  // Round d to FP32, ties to even, and form the chunk pair
  assign total_round  = total_guard_p14 && (total_sticky_p14 || total_mant_p14[0]);
  assign total_packed = {total_exp_p14 - 8'd1, 23'd0} + {7'd0, total_mant_p14} + 31'(total_round);

  always_comb begin
    pair.m = chunk_q[DEPTH-1];
    case (chunk_q[DEPTH-1].cls)
      SMX_FINITE:  pair.d = {1'b0, total_packed};
      SMX_NEG_INF: pair.d = '0;
      default:     pair.d = FP32_QNAN;
    endcase
  end

  // Output pass: multiply each power by the reciprocal's significand
  for (genvar l = 0; l < LANES; l++) begin : g_prod
    always_comb begin
      for (int row = 0; row < POW_W; row++) begin
        prod_rows[l][row] = pow_p11[l].sig[row] ? (PROD_W'(side_q[POW_STAGE].recip_sig) << row) : '0;
      end
    end

    dv_vec_csa #(
        .ROWS (POW_W),
        .WIDTH(PROD_W)
    ) u_csa (
        .csa_rows (prod_rows[l]),
        .csa_sum  (prod_sum[l]),
        .csa_carry(prod_carry[l])
    );
  end

  // The biased exponent of the product is n + e + 127, one more when its top bit is 47
  always_ff @(posedge clk) begin
    if (enable) begin
      for (int l = 0; l < LANES; l++) begin
        prod_sum_p12[l] <= prod_sum[l];
        prod_carry_p12[l] <= prod_carry[l];
        exp_p12[l]        <= signed'({pow_p11[l].exp[POW_EXP_W-1], pow_p11[l].exp}) +
            signed'({side_q[POW_STAGE].recip_exp[9], side_q[POW_STAGE].recip_exp}) +
            signed'({FP32_BIAS[9], FP32_BIAS});
        zero_p12[l] <= pow_p11[l].zero || side_q[POW_STAGE].recip_zero;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (enable) begin
      for (int l = 0; l < LANES; l++) begin
        prod_p13[l] <= prod_sum_p12[l] + prod_carry_p12[l];
        exp_p13[l]  <= exp_p12[l];
        zero_p13[l] <= zero_p12[l];
      end
    end
  end

  // Place the product for rounding. A normal result keeps its top bit at 47. A subnormal one
  // is shifted right by minus the exponent, and the bits shifted out go to the sticky bit.
  // Nothing overflows, because the power is at most 1 and a finite reciprocal at most the
  // largest FP32 value.
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      exp_top[l] = exp_p13[l] + signed'({(EXP_W - 1)'(0), prod_p13[l][PROD_W-1]});
      tiny[l] = (exp_top[l] <= 0);
      right_shift[l] = (exp_p13[l] < SHIFT_OUT) ? 6'd63 : 6'(-exp_p13[l]);
      lost_mask[l] = ~(64'hFFFF_FFFF_FFFF_FFFF << right_shift[l]);
      if (tiny[l]) begin
        frame[l] = prod_p13[l] >> right_shift[l];
      end else if (prod_p13[l][PROD_W-1]) begin
        frame[l] = prod_p13[l];
      end else begin
        frame[l] = {prod_p13[l][PROD_W-2:0], 1'b0};
      end
    end
  end

  always_ff @(posedge clk) begin
    if (enable) begin
      for (int l = 0; l < LANES; l++) begin
        mant_p14[l] <= frame[l][PROD_W-1-:POW_W];
        guard_p14[l] <= frame[l][PROD_W-1-POW_W];
        sticky_p14[l] <= (frame[l][PROD_W-2-POW_W:0] != '0) ||
            (tiny[l] && ((prod_p13[l] & lost_mask[l][PROD_W-1:0]) != '0));
        base_p14[l] <= tiny[l] ? 8'd0 : 8'(exp_top[l] - 11'sd1);
        zero_p14[l] <= zero_p13[l];
      end
    end
  end

  // Round to FP32, ties to even, and pick the result
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      round_up[l]   = guard_p14[l] && (sticky_p14[l] || mant_p14[l][0]);
      packed_sum[l] = {base_p14[l], 23'd0} + {7'd0, mant_p14[l]} + 31'(round_up[l]);
      if (side_q[DEPTH-1].row_nan || (side_q[DEPTH-1].row_max.cls == SMX_NAN) ||
          (side_q[DEPTH-1].row_max.cls == SMX_POS_INF)) begin
        result[l] = FP32_QNAN;
      end else if ((side_q[DEPTH-1].row_max.cls == SMX_NEG_INF) ||
                   (class_q[DEPTH-1][l] == SMX_NEG_INF)) begin
        result[l] = '0;
      end else if (class_q[DEPTH-1][l] != SMX_FINITE) begin
        result[l] = FP32_QNAN;
      end else if (zero_p14[l]) begin
        result[l] = {side_q[DEPTH-1].recip_sign, 31'd0};
      end else begin
        result[l] = {side_q[DEPTH-1].recip_sign, packed_sum[l]};
      end
    end
  end

  always_ff @(posedge clk) begin
    if (enable) begin
      path_pair_p15   <= pair;
      path_result_p15 <= result;
    end
  end

  assign path_valid_p15 = valid_q[DEPTH];
  assign path_pass_p15  = side_q[DEPTH].pass;
  assign path_tag_p15   = side_q[DEPTH].tag;

endmodule
