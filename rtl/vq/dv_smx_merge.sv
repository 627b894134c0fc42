// Softmax statistics pair merge

module dv_smx_merge
  import dv_smx_pkg::*;
#(
    parameter int unsigned TAG_W = 1
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     enable,
    input  logic                     merge_valid_m0,
    input  dv_smx_pair_t             merge_a_m0,
    input  dv_smx_pair_t             merge_b_m0,
    input  logic         [TAG_W-1:0] merge_tag_m0,
    output logic                     merge_valid_m4,
    output dv_smx_pair_t             merge_sum_m4,
    output logic         [TAG_W-1:0] merge_tag_m4
);

  localparam int unsigned DIFF_W = M_W + 2;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    dv_smx_max_t m;
  } dv_smx_merge_tag_t;

  // Scale a term down by 2^-k for an exponent field that has already taken the shift. An
  // infinity or NaN passes, and a result below 2^-126 becomes a zero of the same sign. A
  // subnormal term always falls below, since k is at least 1.
  function automatic logic [31:0] scale(logic [31:0] value, logic signed [DIFF_W-1:0] exp_field);
    logic [31:0] term;
    if (value[30:23] == 8'hFF) begin
      term = value;
    end else if ((value[30:23] == '0) || (exp_field <= 0)) begin
      term = {value[31], 31'd0};
    end else begin
      term = {value[31], exp_field[7:0], value[22:0]};
    end
    return term;
  endfunction

  logic signed       [DIFF_W-1:0] a_m;
  logic signed       [DIFF_W-1:0] b_m;
  logic signed       [DIFF_W-1:0] m_diff;
  logic signed       [DIFF_W-1:0] a_exp_field;
  logic signed       [DIFF_W-1:0] b_exp_field;
  logic                           a_finite;
  logic                           b_finite;
  logic                           a_behind;
  logic                           b_behind;
  dv_smx_max_t                    m_m0;
  logic              [      31:0] a_term;
  logic              [      31:0] b_term;

  logic                           valid_m1;
  logic              [      31:0] a_term_m1;
  logic              [      31:0] b_term_m1;
  dv_smx_merge_tag_t              tag_m1;
  dv_smx_merge_tag_t              tag_m4;

  // Compare the maxima
  assign a_m = DIFF_W'(merge_a_m0.m.value);
  assign b_m = DIFF_W'(merge_b_m0.m.value);
  assign m_diff = a_m - b_m;
  assign a_finite = (merge_a_m0.m.cls == SMX_FINITE);
  assign b_finite = (merge_b_m0.m.cls == SMX_FINITE);

  // Shifted exponent fields, Ea - (Mb - Ma) and Eb - (Ma - Mb)
  assign a_exp_field = DIFF_W'(merge_a_m0.d[30:23]) + a_m - b_m;
  assign b_exp_field = DIFF_W'(merge_b_m0.d[30:23]) + b_m - a_m;

  // Find the pair whose maximum lies below the other
  assign a_behind = b_finite && ((merge_a_m0.m.cls == SMX_NEG_INF) || (a_finite && (m_diff < 0)));
  assign b_behind = a_finite && ((merge_b_m0.m.cls == SMX_NEG_INF) || (b_finite && (m_diff > 0)));

  always_comb begin
    m_m0 = '{cls: SMX_FINITE, value: '0};
    if ((merge_a_m0.m.cls == SMX_NAN) || (merge_b_m0.m.cls == SMX_NAN)) begin
      m_m0.cls = SMX_NAN;
    end else if ((merge_a_m0.m.cls == SMX_POS_INF) || (merge_b_m0.m.cls == SMX_POS_INF)) begin
      m_m0.cls = SMX_POS_INF;
    end else if (!a_finite && !b_finite) begin
      m_m0.cls = SMX_NEG_INF;
    end else begin
      m_m0.value = a_behind ? merge_b_m0.m.value : merge_a_m0.m.value;
    end
  end

  // Form the two terms. A NaN or +Inf maximum turns the sum into NaN through its first term.
  always_comb begin
    a_term = merge_a_m0.d;
    b_term = merge_b_m0.d;
    if ((m_m0.cls == SMX_NAN) || (m_m0.cls == SMX_POS_INF)) begin
      a_term = SMX_QNAN;
    end else begin
      if (a_behind) begin
        a_term = a_finite ? scale(merge_a_m0.d, a_exp_field) : 32'd0;
      end
      if (b_behind) begin
        b_term = b_finite ? scale(merge_b_m0.d, b_exp_field) : 32'd0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_m1 <= 1'b0;
    end else if (enable) begin
      valid_m1 <= merge_valid_m0;
    end
  end

  always_ff @(posedge clk) begin
    if (enable) begin
      a_term_m1 <= a_term;
      b_term_m1 <= b_term;
      tag_m1    <= '{tag: merge_tag_m0, m: m_m0};
    end
  end

  // Add the terms
  dv_smx_fadd #(
      .TAG_W($bits(dv_smx_merge_tag_t))
  ) u_fadd (
      .clk          (clk),
      .rst_n        (rst_n),
      .enable       (enable),
      .fadd_valid_f0(valid_m1),
      .fadd_a_f0    (a_term_m1),
      .fadd_b_f0    (b_term_m1),
      .fadd_tag_f0  (tag_m1),
      .fadd_valid_f3(merge_valid_m4),
      .fadd_sum_f3  (merge_sum_m4.d),
      .fadd_tag_f3  (tag_m4)
  );

  assign merge_sum_m4.m = tag_m4.m;
  assign merge_tag_m4   = tag_m4.tag;

endmodule
