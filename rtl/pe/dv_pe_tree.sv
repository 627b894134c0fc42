// PE stages 3 to 5: reduction tree, block register and normalization

module dv_pe_tree
  import dv_pe_pkg::*;
(
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  dv_pe_ctl_t                                  mul_tree_ctl_s2,
    input  dv_pe_mode_e                                 mul_tree_mode_s2,
    input  logic signed [PE_BEXP_W-1:0]                 mul_tree_sigma_s2,
    input  logic                                        mul_tree_scale_nan_s2,
    input  dv_pe_spec_t                                 mul_tree_spec_s2,
    input  logic        [ PE_EXP_W-1:0]                 mul_tree_emax_s3,
    input  logic        [ PE_SLOTS-1:0][PE_ALIGN_W-1:0] mul_tree_mag_s3,
    input  logic        [ PE_SLOTS-1:0]                 mul_tree_neg_s3,
    output dv_pe_ctl_t                                  tree_acc_ctl_s4,
    output logic signed [PE_BEXP_W-1:0]                 tree_acc_exp_s4,
    output dv_pe_ctl_t                                  tree_acc_ctl_s5,
    output dv_pe_fop_t                                  tree_acc_block_s5
);

  localparam int unsigned LEVEL1_NODES = PE_SLOTS / 4;
  localparam int unsigned LEVEL2_NODES = LEVEL1_NODES / 4;
  localparam int unsigned LZC_W = 32;
  localparam int unsigned LZC_COUNT_W = $clog2(LZC_W) + 1;
  localparam int unsigned EXP_LOW_W = LZC_COUNT_W - 1;
  localparam int unsigned EXP_HIGH_W = PE_BEXP_W - EXP_LOW_W;

  logic        [    PE_SLOTS-1:0][PE_WIN_W-1:0]               term;
  logic        [LEVEL1_NODES-1:0][PE_WIN_W-1:0]               level1_sum;
  logic        [LEVEL1_NODES-1:0][PE_WIN_W-1:0]               level1_carry;
  logic        [LEVEL2_NODES-1:0][         1:0][PE_WIN_W-1:0] level2_half_sum;
  logic        [LEVEL2_NODES-1:0][         1:0][PE_WIN_W-1:0] level2_half_carry;
  logic        [LEVEL2_NODES-1:0][PE_WIN_W-1:0]               level2_sum;
  logic        [LEVEL2_NODES-1:0][PE_WIN_W-1:0]               level2_carry;
  logic        [    PE_NEG_W-1:0]                             neg_count;

  dv_pe_ctl_t                                                 ctl_s3;
  dv_pe_mode_e                                                mode_s3;
  logic signed [   PE_BEXP_W-1:0]                             sigma_s3;
  logic                                                       scale_nan_s3;
  dv_pe_spec_t                                                spec_s3;
  logic        [    PE_EXP_W-1:0]                             emax_s3;
  logic        [LEVEL2_NODES-1:0][PE_WIN_W-1:0]               sum_s3;
  logic        [LEVEL2_NODES-1:0][PE_WIN_W-1:0]               carry_s3;
  logic        [    PE_NEG_W-1:0]                             neg_count_s3;

  logic        [    PE_WIN_W-1:0]                             level3_sum;
  logic        [    PE_WIN_W-1:0]                             level3_carry;
  logic        [    PE_WIN_W-1:0]                             block_prev;
  logic        [    PE_WIN_W-1:0]                             merge_sum;
  logic        [    PE_WIN_W-1:0]                             merge_carry;
  logic        [    PE_WIN_W-1:0]                             block_next;
  logic        [    PE_SIG_W-1:0]                             block_less_next;
  dv_pe_spec_t                                                spec_next;
  logic signed [   PE_BEXP_W-1:0]                             frac_bits;
  logic signed [   PE_BEXP_W-1:0]                             exp_base_next;

  dv_pe_ctl_t                                                 ctl_s4;
  logic                                                       scale_nan_s4;
  dv_pe_spec_t                                                spec_s4;
  logic        [    PE_WIN_W-1:0]                             block_s4;
  logic        [    PE_SIG_W-1:0]                             block_less_s4;
  logic signed [   PE_BEXP_W-1:0]                             exp_base_s4;
  logic        [  EXP_HIGH_W-1:0]                             exp_high_less_s4;

  logic        [    PE_SIG_W-1:0]                             mag_pos;
  logic        [    PE_SIG_W-1:0]                             mag_neg;
  logic        [ LZC_COUNT_W-1:0]                             lzc_pos;
  logic        [ LZC_COUNT_W-1:0]                             lzc_neg;
  logic        [    PE_SIG_W-1:0]                             block_mag;
  logic        [ LZC_COUNT_W-1:0]                             block_lzc;
  logic        [    PE_SIG_W-1:0]                             block_norm;
  logic        [     EXP_LOW_W:0]                             exp_low;
  dv_pe_fop_t                                                 block_value;

  // Widen the magnitudes and invert negative ones; the +1 of each negation
  // enters later as one count
  for (genvar i = 0; i < PE_SLOTS; i++) begin : g_term
    assign term[i] = PE_WIN_W'(mul_tree_mag_s3[i]) ^ {PE_WIN_W{mul_tree_neg_s3[i]}};
  end

  always_comb begin
    neg_count = '0;
    for (int i = 0; i < PE_SLOTS; i++) begin
      neg_count = neg_count + PE_NEG_W'(mul_tree_neg_s3[i]);
    end
  end

  // First fan-in-4 level
  for (genvar n = 0; n < LEVEL1_NODES; n++) begin : g_level1
    dv_pe_csa42 #(
        .WIDTH(PE_WIN_W)
    ) u_csa (
        .csa_in0  (term[4*n]),
        .csa_in1  (term[4*n+1]),
        .csa_in2  (term[4*n+2]),
        .csa_in3  (term[4*n+3]),
        .csa_sum  (level1_sum[n]),
        .csa_carry(level1_carry[n])
    );
  end

  // Second fan-in-4 level, four carry-save pairs per node
  for (genvar n = 0; n < LEVEL2_NODES; n++) begin : g_level2
    for (genvar h = 0; h < 2; h++) begin : g_half
      dv_pe_csa42 #(
          .WIDTH(PE_WIN_W)
      ) u_csa_half (
          .csa_in0  (level1_sum[4*n+2*h]),
          .csa_in1  (level1_carry[4*n+2*h]),
          .csa_in2  (level1_sum[4*n+2*h+1]),
          .csa_in3  (level1_carry[4*n+2*h+1]),
          .csa_sum  (level2_half_sum[n][h]),
          .csa_carry(level2_half_carry[n][h])
      );
    end

    dv_pe_csa42 #(
        .WIDTH(PE_WIN_W)
    ) u_csa_node (
        .csa_in0  (level2_half_sum[n][0]),
        .csa_in1  (level2_half_carry[n][0]),
        .csa_in2  (level2_half_sum[n][1]),
        .csa_in3  (level2_half_carry[n][1]),
        .csa_sum  (level2_sum[n]),
        .csa_carry(level2_carry[n])
    );
  end

  // Stage 3 registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_s3 <= '0;
    end else begin
      ctl_s3.valid <= mul_tree_ctl_s2.valid;
      if (mul_tree_ctl_s2.valid) begin
        ctl_s3 <= mul_tree_ctl_s2;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (mul_tree_ctl_s2.valid) begin
      mode_s3 <= mul_tree_mode_s2;
      sigma_s3 <= mul_tree_sigma_s2;
      scale_nan_s3 <= mul_tree_scale_nan_s2;
      spec_s3 <= mul_tree_spec_s2;
      emax_s3 <= mul_tree_emax_s3;
      sum_s3 <= level2_sum;
      carry_s3 <= level2_carry;
      neg_count_s3 <= neg_count;
    end
  end

  // Last fan-in-4 level, then the exact block sum
  dv_pe_csa42 #(
      .WIDTH(PE_WIN_W)
  ) u_level3 (
      .csa_in0  (sum_s3[0]),
      .csa_in1  (carry_s3[0]),
      .csa_in2  (sum_s3[1]),
      .csa_in3  (carry_s3[1]),
      .csa_sum  (level3_sum),
      .csa_carry(level3_carry)
  );

  assign block_prev = ctl_s3.block_first ? '0 : block_s4;

  dv_pe_csa42 #(
      .WIDTH(PE_WIN_W)
  ) u_merge (
      .csa_in0  (level3_sum),
      .csa_in1  (level3_carry),
      .csa_in2  (block_prev),
      .csa_in3  (PE_WIN_W'(neg_count_s3)),
      .csa_sum  (merge_sum),
      .csa_carry(merge_carry)
  );

  // Add the sum less one beside the sum, so that stage 5 reads a negative
  // block's magnitude as the complement of a register and needs no carry
  // chain ahead of its leading-zero count
  always_comb begin
    block_next = merge_sum + merge_carry;
    block_less_next = ~(merge_sum[PE_SIG_W-1:0] ^ merge_carry[PE_SIG_W-1:0])
                    + {merge_sum[PE_SIG_W-2:0] | merge_carry[PE_SIG_W-2:0], 1'b0};
    spec_next = ctl_s3.block_first ? spec_s3 : (spec_s4 | spec_s3);
  end

  // Exponent of the window's bit 0 with the scales; its upper bits less one
  // are kept for the borrow of the leading-zero subtract
  always_comb begin
    case (mode_s3)
      PE_MODE_2X2: frac_bits = PE_BEXP_W'(PE_FRAC_2X2);
      PE_MODE_8X8: frac_bits = PE_BEXP_W'(PE_FRAC_8X8);
      default:     frac_bits = PE_BEXP_W'(PE_FRAC_4X4);
    endcase
    exp_base_next = PE_BEXP_W'(emax_s3) + sigma_s3 - frac_bits
                  - PE_BEXP_W'(PE_EXP_OFFSET) + PE_BEXP_W'(PE_EXP_BIAS_SIG);
  end

  // Stage 4 registers; tile markers of a block come from its first step
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_s4 <= '0;
    end else begin
      ctl_s4.valid <= ctl_s3.valid;
      if (ctl_s3.valid) begin
        ctl_s4.block_first <= ctl_s3.block_first;
        ctl_s4.block_last <= ctl_s3.block_last;
        ctl_s4.tile_last <= ctl_s3.tile_last;
        ctl_s4.buffer <= ctl_s3.buffer;
        if (ctl_s3.block_first) begin
          ctl_s4.tile_first <= ctl_s3.tile_first;
          ctl_s4.acc_load   <= ctl_s3.acc_load;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ctl_s3.valid) begin
      scale_nan_s4 <= scale_nan_s3;
      spec_s4 <= spec_next;
      block_s4 <= block_next;
      block_less_s4 <= block_less_next;
      exp_base_s4 <= exp_base_next;
      exp_high_less_s4 <= exp_base_next[PE_BEXP_W-1:EXP_LOW_W] - EXP_HIGH_W'(1);
    end
  end

  // Count leading zeros of both magnitudes at once; the sign picks one
  always_comb begin
    mag_pos = block_s4[PE_SIG_W-1:0];
    mag_neg = ~block_less_s4;
  end

  dv_pe_lzc #(
      .WIDTH(LZC_W)
  ) u_lzc_pos (
      .lzc_in   ({mag_pos, (LZC_W - PE_SIG_W)'(0)}),
      .lzc_count(lzc_pos)
  );

  dv_pe_lzc #(
      .WIDTH(LZC_W)
  ) u_lzc_neg (
      .lzc_in   ({mag_neg, (LZC_W - PE_SIG_W)'(0)}),
      .lzc_count(lzc_neg)
  );

  // Normalize, shifting by the count's upper bits first because the leading
  // zero count settles from its top bit down. A count of LZC_W only occurs
  // for a zero block, which needs no shift.
  always_comb begin
    block_mag  = block_s4[PE_WIN_W-1] ? mag_neg : mag_pos;
    block_lzc  = block_s4[PE_WIN_W-1] ? lzc_neg : lzc_pos;
    block_norm = block_mag;
    for (int level = EXP_LOW_W - 1; level >= 0; level--) begin
      if (block_lzc[level]) begin
        block_norm = block_norm << (1 << level);
      end
    end
    exp_low = {1'b0, exp_base_s4[EXP_LOW_W-1:0]} - {1'b0, block_lzc[EXP_LOW_W-1:0]};
  end

  always_comb begin
    block_value.nan = spec_s4.nan || scale_nan_s4 || (spec_s4.pos_inf && spec_s4.neg_inf);
    block_value.infinite = spec_s4.pos_inf || spec_s4.neg_inf;
    block_value.sign = block_value.infinite ? spec_s4.neg_inf : block_s4[PE_WIN_W-1];
    block_value.sig = block_norm;

    // A zero block takes the smallest exponent, so that the adder never
    // aligns the phase to it
    if (block_s4 == '0) begin
      block_value.exp = PE_BEXP_W'(1);
    end else begin
      block_value.exp = {
        exp_low[EXP_LOW_W] ? exp_high_less_s4 : exp_base_s4[PE_BEXP_W-1:EXP_LOW_W],
        exp_low[EXP_LOW_W-1:0]
      };
    end
  end

  // Markers and exponent of the block that enters stage 5 next
  always_comb begin
    tree_acc_ctl_s4 = ctl_s4;
    tree_acc_ctl_s4.valid = ctl_s4.valid && ctl_s4.block_last;
    tree_acc_exp_s4 = block_value.exp;
  end

  // Stage 5 registers: one normalized block value per finished block
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tree_acc_ctl_s5 <= '0;
    end else begin
      tree_acc_ctl_s5.valid <= tree_acc_ctl_s4.valid;
      if (tree_acc_ctl_s4.valid) begin
        tree_acc_ctl_s5 <= tree_acc_ctl_s4;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (tree_acc_ctl_s4.valid) begin
      tree_acc_block_s5 <= block_value;
    end
  end

endmodule
