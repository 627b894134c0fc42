// PE stage 1: element decode and product exponents

module dv_pe_dec
  import dv_pkg::*;
  import dv_pe_pkg::*;
#(
    parameter bit TRAINING = 1'b0
) (
    input  logic                                                 clk,
    input  logic                                                 rst_n,
    input  logic            [              2:0]                  pe_col,
    input  dv_pe_ctl_t                                           pe_dec_ctl_s0,
    input  logic                                                 pe_dec_depthwise_s0,
    input  dv_pe_mode_e                                          pe_dec_mode_s0,
    input  dv_pe_fmt_sel_t                                       pe_dec_sel_a_s0,
    input  dv_pe_fmt_sel_t                                       pe_dec_sel_b_s0,
    input  dv_lane_step_t                                        pe_dec_a_s0,
    input  dv_lane_step_t                                        pe_dec_b_s0,
    input  logic            [   PE_SUBMULS-1:0][PE_NARROW_W-1:0] pe_dec_exp_a_s0,
    input  logic            [   PE_SUBMULS-1:0][PE_NARROW_W-1:0] pe_dec_exp_b_s0,
    input  dv_pe_wide_exp_t [PE_WIDE_ELEMS-1:0]                  pe_dec_wide_a_s0,
    input  dv_pe_wide_exp_t [PE_WIDE_ELEMS-1:0]                  pe_dec_wide_b_s0,
    input  logic            [     PE_EXP_W-1:0]                  pe_dec_dw_scale_s0,
    input  logic                                                 pe_dec_sparse_nan_s0,
    output dv_pe_ctl_t                                           dec_mul_ctl_s1,
    output dv_pe_mode_e                                          dec_mul_mode_s1,
    output logic            [   PE_SUBMULS-1:0][            3:0] dec_mul_sub_a_s1,
    output logic            [   PE_SUBMULS-1:0][            3:0] dec_mul_sub_b_s1,
    output logic            [     PE_SLOTS-1:0][   PE_EXP_W-1:0] dec_mul_code_s1,
    output logic            [     PE_SLOTS-1:0]                  dec_mul_sign_s1,
    output logic            [     PE_EXP_W-1:0]                  dec_mul_cmax_s1,
    output logic            [     PE_EXP_W-1:0]                  dec_mul_cmax_pair,
    output logic signed     [    PE_BEXP_W-1:0]                  dec_mul_sigma_s1,
    output logic                                                 dec_mul_scale_nan_s1,
    output dv_pe_spec_t                                          dec_mul_spec_s1
);

  // Exponents of E2M1 elements in 2x2 mode run from E2M1_EXP_MIN over
  // three values, so a product exponent is one of E2M1_SUMS
  localparam int E2M1_EXP_MIN = -1;
  localparam int unsigned E2M1_SUMS = 5;
  localparam int unsigned E2M1_SUM_W = 3;

  // Product exponents of 4x4 mode in a narrow code, relative to the step's
  // formats; 0 marks no product. A product's code is the sum of its narrow
  // element exponents with NARROW_MARK set, so that a slot without a product
  // lies more than the window below every product of its block.
  localparam int unsigned NARROW_W = PE_NARROW_W + 2;
  localparam int NARROW_MARK = 1 << (NARROW_W - 1);

  dv_pe_mode_e                                   mode;
  logic                                          is_bf16;
  logic                                          depthwise;

  dv_pe_elem_t [   PE_SUBMULS-1:0]               elem_a_4x4;
  dv_pe_elem_t [   PE_SUBMULS-1:0]               elem_b_4x4;
  dv_pe_elem_t [     PE_SLOTS-1:0]               elem_a_2x2;
  dv_pe_elem_t [     PE_SLOTS-1:0]               elem_b_2x2;
  dv_pe_elem_t [PE_WIDE_ELEMS-1:0]               elem_a_8x8;
  dv_pe_elem_t [PE_WIDE_ELEMS-1:0]               elem_b_8x8;
  dv_pe_elem_t [PE_WIDE_ELEMS-1:0]               bf16_a;
  dv_pe_elem_t [PE_WIDE_ELEMS-1:0]               bf16_b;
  dv_pe_elem_t                                   bf16_dw_a;
  dv_pe_elem_t                                   bf16_dw_b;

  logic signed [    PE_BEXP_W-1:0]               scale_sum;
  logic signed [    PE_BEXP_W-1:0]               sigma;
  logic                                          scale_nan;

  logic        [     PE_SLOTS-1:0][PE_EXP_W-1:0] slot_code;
  logic        [     PE_SLOTS-1:0]               slot_sign;
  logic        [     PE_SLOTS-1:0]               slot_nan;
  logic        [     PE_SLOTS-1:0]               slot_inf;
  logic        [   PE_SUBMULS-1:0][         3:0] sub_a;
  logic        [   PE_SUBMULS-1:0][         3:0] sub_b;
  logic        [     PE_EXP_W-1:0]               cmax;
  logic        [   PE_SUBMULS-1:0][NARROW_W-1:0] narrow_code;
  logic        [PE_WIDE_ELEMS-1:0][PE_EXP_W-1:0] wide_code;
  dv_pe_spec_t                                   spec;

  // Classify the step
  always_comb begin
    mode = pe_dec_mode_s0;
    depthwise = pe_dec_depthwise_s0;
    is_bf16 = pe_dec_sel_a_s0.bf16;
  end

  // Add both scales once; NaN scales only matter for MX formats. A 4x4
  // product code is the exponent less both formats' smallest exponents plus
  // two and NARROW_MARK, and PE_EXP_OFFSET stands for that part here.
  always_comb begin
    scale_sum = PE_BEXP_W'(pe_dec_a_s0.scale) + PE_BEXP_W'(pe_dec_b_s0.scale)
              - PE_BEXP_W'(2 * E8M0_BIAS);
    scale_nan = !is_bf16 && ((pe_dec_a_s0.scale == E8M0_NAN) || (pe_dec_b_s0.scale == E8M0_NAN));
    if (depthwise || is_bf16) begin
      sigma = '0;
    end else if (mode == PE_MODE_4X4) begin
      sigma = scale_sum + narrow_exp_min(pe_dec_sel_a_s0) + narrow_exp_min(pe_dec_sel_b_s0) -
          PE_BEXP_W'(2 + NARROW_MARK) + PE_BEXP_W'(PE_EXP_OFFSET);
    end else begin
      sigma = scale_sum;
    end
  end

  // Decode sixteen elements per operand for 4x4 products
  for (genvar k = 0; k < PE_SUBMULS; k++) begin : g_dec_4x4
    always_comb begin
      elem_a_4x4[k] =
          decode_mx(pe_dec_sel_a_s0, element_code(pe_dec_sel_a_s0, pe_dec_a_s0.elems, k));
      elem_b_4x4[k] =
          decode_mx(pe_dec_sel_b_s0, element_code(pe_dec_sel_b_s0, pe_dec_b_s0.elems, k));
    end
  end

  // Decode thirty-two E2M1 elements per operand for 2x2 products
  for (genvar k = 0; k < PE_SLOTS; k++) begin : g_dec_2x2
    always_comb begin
      elem_a_2x2[k] = decode_e2m1(pe_dec_a_s0.elems[4*k+:4]);
      elem_b_2x2[k] = decode_e2m1(pe_dec_b_s0.elems[4*k+:4]);
      elem_a_2x2[k].sig = {6'b0, elem_a_2x2[k].sig[3:2]};
      elem_b_2x2[k].sig = {6'b0, elem_b_2x2[k].sig[3:2]};
      elem_a_2x2[k].exp = elem_a_2x2[k].exp + 10'sd2;
      elem_b_2x2[k].exp = elem_b_2x2[k].exp + 10'sd2;
    end
  end

  // Decode BF16 elements in the training build only
  if (TRAINING) begin : g_bf16
    for (genvar g = 0; g < PE_WIDE_ELEMS; g++) begin : g_lane
      assign bf16_a[g] = decode_bf16(pe_dec_a_s0.elems[16*g+:16]);
      assign bf16_b[g] = decode_bf16(pe_dec_b_s0.elems[16*g+:16]);
    end
    assign bf16_dw_a = decode_bf16(pe_dec_a_s0.elems[16*pe_col+:16]);
    assign bf16_dw_b = decode_bf16(pe_dec_b_s0.elems[16*pe_col+:16]);
  end else begin : g_no_bf16
    assign bf16_a = '0;
    assign bf16_b = '0;
    assign bf16_dw_a = '0;
    assign bf16_dw_b = '0;
  end

  // Decode the wide elements: MXINT8, BF16 or the depthwise element
  for (genvar g = 0; g < PE_WIDE_ELEMS; g++) begin : g_dec_8x8
    if (g == 0) begin : g_lane0
      always_comb begin
        if (depthwise) begin
          elem_a_8x8[g] = decode_dw(
              pe_dec_sel_a_s0, dw_field(pe_dec_sel_a_s0, pe_dec_a_s0.elems, pe_col), bf16_dw_a);
          elem_b_8x8[g] = decode_dw(
              pe_dec_sel_b_s0, dw_field(pe_dec_sel_b_s0, pe_dec_b_s0.elems, pe_col), bf16_dw_b);
        end else begin
          elem_a_8x8[g] = is_bf16 ? bf16_a[g] : decode_int8(pe_dec_a_s0.elems[8*g+:8]);
          elem_b_8x8[g] = is_bf16 ? bf16_b[g] : decode_int8(pe_dec_b_s0.elems[8*g+:8]);
        end
      end
    end else begin : g_lane
      always_comb begin
        elem_a_8x8[g] = is_bf16 ? bf16_a[g] : decode_int8(pe_dec_a_s0.elems[8*g+:8]);
        elem_b_8x8[g] = is_bf16 ? bf16_b[g] : decode_int8(pe_dec_b_s0.elems[8*g+:8]);
      end
    end
  end

  // Product exponent codes of the wide lanes, from the exponents decoded
  // ahead of the operand registers and the scales of a depthwise step
  always_comb begin
    for (int g = 0; g < PE_WIDE_ELEMS; g++) begin
      if (pe_dec_wide_a_s0[g].counts && pe_dec_wide_b_s0[g].counts) begin
        wide_code[g] = pe_dec_wide_a_s0[g].exp + pe_dec_wide_b_s0[g].exp + pe_dec_dw_scale_s0
                     + PE_EXP_W'(PE_EXP_OFFSET);
      end else begin
        wide_code[g] = '0;
      end
    end
  end

  // Route significands to the sub-multipliers and form product slots
  always_comb begin
    sub_a = '0;
    sub_b = '0;
    slot_code = '0;
    slot_sign = '0;
    slot_nan = '0;
    slot_inf = '0;
    case (mode)
      PE_MODE_2X2: begin
        for (int k = 0; k < PE_SUBMULS; k++) begin
          sub_a[k] = {elem_a_2x2[2*k+1].sig[1:0], elem_a_2x2[2*k].sig[1:0]};
          sub_b[k] = {elem_b_2x2[2*k+1].sig[1:0], elem_b_2x2[2*k].sig[1:0]};
        end
        // Zero products may set the maximum here without effect, because
        // E2M1 products span five exponents and stay exact in the window
        for (int s = 0; s < PE_SLOTS; s++) begin
          slot_code[s] = unsigned'(elem_a_2x2[s].exp) + unsigned'(elem_b_2x2[s].exp)
                       + PE_EXP_W'(PE_EXP_OFFSET);
          slot_sign[s] = elem_a_2x2[s].sign ^ elem_b_2x2[s].sign;
        end
      end
      PE_MODE_8X8: begin
        // A depthwise step has its single product in group 0
        for (int g = 0; g < PE_GROUPS; g++) begin
          if ((g == 0) || !depthwise) begin
            for (int s = 0; s < 4; s++) begin
              sub_a[4*g+s] = s[1] ? elem_a_8x8[g].sig[7:4] : elem_a_8x8[g].sig[3:0];
              sub_b[4*g+s] = s[0] ? elem_b_8x8[g].sig[7:4] : elem_b_8x8[g].sig[3:0];
            end
            slot_code[8*g] = wide_code[g];
            slot_sign[8*g] = elem_a_8x8[g].sign ^ elem_b_8x8[g].sign;
            slot_nan[8*g]  = product_nan(elem_a_8x8[g], elem_b_8x8[g]);
            slot_inf[8*g]  = product_inf(elem_a_8x8[g], elem_b_8x8[g]);
          end
        end
      end
      default: begin
        for (int k = 0; k < PE_SUBMULS; k++) begin
          sub_a[k] = elem_a_4x4[k].sig[3:0];
          sub_b[k] = elem_b_4x4[k].sig[3:0];
          slot_code[2*k] = PE_EXP_W'(narrow_code[k]);
          slot_sign[2*k] = elem_a_4x4[k].sign ^ elem_b_4x4[k].sign;
          slot_nan[2*k] = product_nan(elem_a_4x4[k], elem_b_4x4[k]);
          slot_inf[2*k] = product_inf(elem_a_4x4[k], elem_b_4x4[k]);
        end
      end
    endcase
  end

  // Find the largest product exponent of the step, with a search for each
  // mode. In 4x4 mode the sixteen product exponents are summed from the
  // element exponents decoded ahead of the operand registers, so that the
  // search does not wait for the format selects, and compared in NARROW_W
  // bits, four at a time. The formats' part of the exponent is the same for
  // every product of a block and joins the scales instead. An 8x8 step has
  // at most four products, in
  // slots 0, 8, 16 and 24. In 2x2 mode a product exponent is one of
  // E2M1_SUMS, and a flag per value does.
  always_comb begin
    logic [PE_SUBMULS/4-1:0][NARROW_W-1:0] narrow_level1;
    logic [NARROW_W-1:0] narrow_max;
    logic [PE_EXP_W-1:0] wide_max;
    logic [E2M1_SUMS-1:0] sum_seen;
    logic [E2M1_SUM_W-1:0] sum_max;

    for (int k = 0; k < PE_SUBMULS; k++) begin
      if ((pe_dec_exp_a_s0[k] == '0) || (pe_dec_exp_b_s0[k] == '0)) begin
        narrow_code[k] = '0;
      end else begin
        narrow_code[k] = NARROW_W'(NARROW_MARK) + NARROW_W'(pe_dec_exp_a_s0[k])
                       + NARROW_W'(pe_dec_exp_b_s0[k]);
      end
    end
    for (int i = 0; i < PE_SUBMULS / 4; i++) begin
      narrow_level1[i] = narrow_max4(narrow_code[4*i+:4]);
    end
    narrow_max = narrow_max4(narrow_level1);
    wide_max   = wide_max4(wide_code);

    sum_seen   = '0;
    for (int s = 0; s < PE_SLOTS; s++) begin
      sum_seen = sum_seen | (E2M1_SUMS'(1) << e2m1_sum(elem_a_2x2[s].exp, elem_b_2x2[s].exp));
    end
    sum_max = '0;
    for (int value = 0; value < E2M1_SUMS; value++) begin
      if (sum_seen[value]) begin
        sum_max = E2M1_SUM_W'(value);
      end
    end

    case (mode)
      PE_MODE_2X2: cmax = PE_EXP_W'(PE_EXP_OFFSET + 2 * E2M1_EXP_MIN) + PE_EXP_W'(sum_max);
      PE_MODE_8X8: cmax = wide_max;
      default: begin
        cmax = PE_EXP_W'(narrow_max);
      end
    endcase
  end

  // Summarize special values of the step
  always_comb begin
    spec.nan = |slot_nan || pe_dec_sparse_nan_s0;
    spec.pos_inf = |(slot_inf & ~slot_sign);
    spec.neg_inf = |(slot_inf & slot_sign);
  end

  // Larger of this step's maximum and the one in the stage 1 registers,
  // which belongs to the step before it. Stage 2 takes it as the block
  // maximum when that step opens a block of more than one step.
  assign dec_mul_cmax_pair = (cmax > dec_mul_cmax_s1) ? cmax : dec_mul_cmax_s1;

  // Stage 1 registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_mul_ctl_s1 <= '0;
    end else begin
      dec_mul_ctl_s1.valid <= pe_dec_ctl_s0.valid;
      if (pe_dec_ctl_s0.valid) begin
        dec_mul_ctl_s1 <= pe_dec_ctl_s0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pe_dec_ctl_s0.valid) begin
      dec_mul_mode_s1 <= mode;
      dec_mul_sub_a_s1 <= sub_a;
      dec_mul_sub_b_s1 <= sub_b;
      dec_mul_code_s1 <= slot_code;
      dec_mul_sign_s1 <= slot_sign;
      dec_mul_cmax_s1 <= cmax;
      dec_mul_sigma_s1 <= sigma;
      dec_mul_scale_nan_s1 <= scale_nan;
      dec_mul_spec_s1 <= spec;
    end
  end

  // Special-value class of a product. These helpers take whole element
  // records and read only their class fields.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic product_nan(dv_pe_elem_t a, dv_pe_elem_t b);
    product_nan = a.nan || b.nan || (a.infinite && b.zero) || (a.zero && b.infinite);
  endfunction

  function automatic logic product_inf(dv_pe_elem_t a, dv_pe_elem_t b);
    product_inf = (a.infinite || b.infinite) && !product_nan(a, b);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Product exponent of two E2M1 elements of 2x2 mode, above its least value
  function automatic logic [E2M1_SUM_W-1:0] e2m1_sum(logic signed [9:0] exp_a,
                                                     logic signed [9:0] exp_b);
    e2m1_sum = E2M1_SUM_W'(exp_a + exp_b - 10'(2 * E2M1_EXP_MIN));
  endfunction

  // Largest of four codes in one step: every pair is compared at once, and
  // the first of the largest wins
  function automatic logic [NARROW_W-1:0] narrow_max4(logic [3:0][NARROW_W-1:0] code);
    logic [3:0][3:0] not_less;
    logic [3:0] wins;
    for (int i = 0; i < 4; i++) begin
      for (int j = 0; j < 4; j++) begin
        not_less[i][j] = (i < j) ? (code[i] >= code[j]) : (code[i] > code[j]);
      end
    end
    narrow_max4 = '0;
    for (int i = 0; i < 4; i++) begin
      wins[i] = 1'b1;
      for (int j = 0; j < 4; j++) begin
        if (j != i) begin
          wins[i] = wins[i] && not_less[i][j];
        end
      end
      narrow_max4 = narrow_max4 | ({NARROW_W{wins[i]}} & code[i]);
    end
  endfunction

  function automatic logic [PE_EXP_W-1:0] wide_max4(logic [3:0][PE_EXP_W-1:0] code);
    logic [3:0][3:0] not_less;
    logic [3:0] wins;
    for (int i = 0; i < 4; i++) begin
      for (int j = 0; j < 4; j++) begin
        not_less[i][j] = (i < j) ? (code[i] >= code[j]) : (code[i] > code[j]);
      end
    end
    wide_max4 = '0;
    for (int i = 0; i < 4; i++) begin
      wins[i] = 1'b1;
      for (int j = 0; j < 4; j++) begin
        if (j != i) begin
          wins[i] = wins[i] && not_less[i][j];
        end
      end
      wide_max4 = wide_max4 | ({PE_EXP_W{wins[i]}} & code[i]);
    end
  endfunction

endmodule
