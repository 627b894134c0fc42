// Softmax row statistics

module dv_smx_rowend
  import dv_smx_pkg::*;
#(
    parameter int unsigned TAG_W = 1
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        enable,
    input  logic                        row_valid_e0,
    input  dv_smx_pair_t [PARTIALS-1:0] row_partials_e0,
    input  logic         [        31:0] row_old_m_e0,
    input  logic         [        31:0] row_old_d_e0,
    input  logic                        row_init_e0,
    input  logic         [   TAG_W-1:0] row_tag_e0,
    output logic                        stats_valid_e20,
    output dv_smx_row_t                 stats_row_e20,
    output logic         [   TAG_W-1:0] stats_tag_e20
);

  localparam int unsigned OLD_DEPTH = 2 * MERGE_LAT - 1;
  localparam int unsigned SIDE_DEPTH = RECIP_LAT - 1;
  localparam int unsigned DIFF_W = M_W + 1;
  localparam int unsigned MAG_W = 24;
  localparam logic [31:0] FP32_ONE = 32'h3F80_0000;
  localparam logic [7:0] EXP_BIAS = 8'd127;
  localparam logic [7:0] EXP_INT = 8'd150;

  typedef enum logic [1:0] {
    RANGE_MID   = 2'd0,
    RANGE_SMALL = 2'd1,
    RANGE_BIG   = 2'd2
  } dv_smx_range_e;

  // Old maximum between the unpack and the ceiling
  typedef struct packed {
    dv_smx_class_e    cls;
    dv_smx_range_e    range;
    logic             sign;
    logic             above_zero;
    logic [MAG_W-1:0] whole;
    logic             fraction;
    logic [31:0]      d;
  } dv_smx_old_t;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    dv_smx_max_t      m_old;
  } dv_smx_stats_tag_t;

  typedef struct packed {
    dv_smx_max_t m;
    logic [31:0] d;
    logic [31:0] m_fp;
    logic [31:0] alpha;
  } dv_smx_side_t;

  // Count leading zeros of a 24-bit magnitude
  function automatic logic [4:0] lead_zeros(logic [MAG_W-1:0] value);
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

  dv_smx_old_t                        old_e0;
  logic              [     MAG_W-1:0] old_sig;
  logic              [           4:0] old_shift;
  logic              [     MAG_W-1:0] old_ceil;
  dv_smx_old_t                        old_e1;
  dv_smx_pair_t                       old_e2;
  dv_smx_pair_t      [ OLD_DEPTH-1:0] old_q;

  logic                               low_valid_e4;
  dv_smx_pair_t                       low_e4;
  dv_smx_pair_t                       high_e4;
  logic              [     TAG_W-1:0] tag_e4;

  logic                               row_valid_e8;
  dv_smx_pair_t                       row_e8;
  logic              [     TAG_W-1:0] tag_e8;
  dv_smx_stats_tag_t                  stats_tag_e8;

  logic                               new_valid_e12;
  dv_smx_pair_t                       new_e12;
  dv_smx_stats_tag_t                  stats_tag_e12;

  dv_smx_pair_t                       new_e13;
  dv_smx_class_e                      old_cls_e13;
  logic signed       [    DIFF_W-1:0] diff_e13;
  logic                               sign_e13;
  logic              [     MAG_W-1:0] mag_e13;

  logic              [           4:0] mag_zeros;
  logic              [     MAG_W-2:0] mag_fraction;
  logic signed       [    DIFF_W-1:0] alpha_exp;
  logic              [          31:0] alpha;
  logic              [          31:0] m_fp;
  dv_smx_side_t      [SIDE_DEPTH-1:0] side_q;
  logic              [          31:0] recip_e20;

  // Unpack the old maximum
  assign old_sig   = {1'b1, row_old_m_e0[22:0]};
  assign old_shift = 5'(EXP_INT - row_old_m_e0[30:23]);

  always_comb begin
    old_e0.sign       = row_old_m_e0[31];
    old_e0.above_zero = !row_old_m_e0[31] && (row_old_m_e0[30:0] != '0);
    old_e0.whole      = old_sig >> old_shift;
    old_e0.fraction   = ((old_sig & ~({MAG_W{1'b1}} << old_shift)) != '0);
    old_e0.d          = row_old_d_e0;
    old_e0.cls        = SMX_FINITE;
    if (row_old_m_e0[30:23] < EXP_BIAS) begin
      old_e0.range = RANGE_SMALL;
    end else if (row_old_m_e0[30:23] >= EXP_INT) begin
      old_e0.range = RANGE_BIG;
    end else begin
      old_e0.range = RANGE_MID;
    end
    if (row_init_e0) begin
      old_e0.cls = SMX_NEG_INF;
      old_e0.d   = '0;
    end else if ((row_old_m_e0[30:23] == 8'hFF) && (row_old_m_e0[22:0] != '0)) begin
      old_e0.cls = SMX_NAN;
    end else if (row_old_m_e0[30:23] == 8'hFF) begin
      old_e0.cls = row_old_m_e0[31] ? SMX_NEG_INF : SMX_POS_INF;
    end
  end

  always_ff @(posedge clk) begin
    if (enable) begin
      old_e1 <= old_e0;
    end
  end

  // Take the ceiling, limited to +-2^23
  assign old_ceil = old_e1.whole + MAG_W'(old_e1.fraction);

  always_comb begin
    old_e2.d       = old_e1.d;
    old_e2.m.cls   = old_e1.cls;
    old_e2.m.value = '0;
    if (old_e1.cls == SMX_FINITE) begin
      unique case (old_e1.range)
        RANGE_BIG:   old_e2.m.value = old_e1.sign ? -M_W'(M_LIMIT) : M_W'(M_LIMIT);
        RANGE_SMALL: old_e2.m.value = M_W'(old_e1.above_zero);
        default:     old_e2.m.value = old_e1.sign ? -M_W'(old_e1.whole) : M_W'(old_ceil);
      endcase
    end
  end

  // Hold the old pair until the row pair is ready
  always_ff @(posedge clk) begin
    if (enable) begin
      old_q <= {old_q[OLD_DEPTH-2:0], old_e2};
    end
  end

  // Merge the partials as (p0 + p1) + (p2 + p3)
  dv_smx_merge #(
      .TAG_W(TAG_W)
  ) u_merge_low (
      .clk           (clk),
      .rst_n         (rst_n),
      .enable        (enable),
      .merge_valid_m0(row_valid_e0),
      .merge_a_m0    (row_partials_e0[0]),
      .merge_b_m0    (row_partials_e0[1]),
      .merge_tag_m0  (row_tag_e0),
      .merge_valid_m4(low_valid_e4),
      .merge_sum_m4  (low_e4),
      .merge_tag_m4  (tag_e4)
  );

  dv_smx_merge #(
      .TAG_W(1)
  ) u_merge_high (
      .clk           (clk),
      .rst_n         (rst_n),
      .enable        (enable),
      .merge_valid_m0(row_valid_e0),
      .merge_a_m0    (row_partials_e0[2]),
      .merge_b_m0    (row_partials_e0[3]),
      .merge_tag_m0  (1'b0),
      // The two halves run in step, so the low half's valid and tag serve both
      /* verilator lint_off PINCONNECTEMPTY */
      .merge_valid_m4(),
      /* verilator lint_on PINCONNECTEMPTY */
      .merge_sum_m4  (high_e4),
      /* verilator lint_off PINCONNECTEMPTY */
      .merge_tag_m4  ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  dv_smx_merge #(
      .TAG_W(TAG_W)
  ) u_merge_row (
      .clk           (clk),
      .rst_n         (rst_n),
      .enable        (enable),
      .merge_valid_m0(low_valid_e4),
      .merge_a_m0    (low_e4),
      .merge_b_m0    (high_e4),
      .merge_tag_m0  (tag_e4),
      .merge_valid_m4(row_valid_e8),
      .merge_sum_m4  (row_e8),
      .merge_tag_m4  (tag_e8)
  );

  // Merge the old statistics with the row
  assign stats_tag_e8 = '{tag: tag_e8, m_old: old_q[OLD_DEPTH-1].m};

  dv_smx_merge #(
      .TAG_W($bits(dv_smx_stats_tag_t))
  ) u_merge_stats (
      .clk           (clk),
      .rst_n         (rst_n),
      .enable        (enable),
      .merge_valid_m0(row_valid_e8),
      .merge_a_m0    (old_q[OLD_DEPTH-1]),
      .merge_b_m0    (row_e8),
      .merge_tag_m0  (stats_tag_e8),
      .merge_valid_m4(new_valid_e12),
      .merge_sum_m4  (new_e12),
      .merge_tag_m4  (stats_tag_e12)
  );

  // Reciprocal of the new normalizer
  dv_smx_recip #(
      .TAG_W(TAG_W)
  ) u_recip (
      .clk           (clk),
      .rst_n         (rst_n),
      .enable        (enable),
      .recip_valid_r0(new_valid_e12),
      .recip_d_r0    (new_e12.d),
      .recip_tag_r0  (stats_tag_e12.tag),
      .recip_valid_r8(stats_valid_e20),
      .recip_value_r8(recip_e20),
      .recip_tag_r8  (stats_tag_e20)
  );

  // Rescale exponent and magnitude of the new maximum
  always_ff @(posedge clk) begin
    if (enable) begin
      new_e13     <= new_e12;
      old_cls_e13 <= stats_tag_e12.m_old.cls;
      diff_e13    <= DIFF_W'(stats_tag_e12.m_old.value) - DIFF_W'(new_e12.m.value);
      sign_e13    <= new_e12.m.value[M_W-1];
      mag_e13     <= MAG_W'(new_e12.m.value[M_W-1] ? -new_e12.m.value : new_e12.m.value);
    end
  end

  // Form alpha, exact down to 2^-149
  assign alpha_exp = diff_e13 + DIFF_W'(EXP_BIAS);

  always_comb begin
    if ((new_e13.m.cls == SMX_NAN) || (new_e13.m.cls == SMX_POS_INF)) begin
      alpha = SMX_QNAN;
    end else if (old_cls_e13 == SMX_NEG_INF) begin
      alpha = (new_e13.m.cls == SMX_NEG_INF) ? FP32_ONE : '0;
    end else if (alpha_exp > 0) begin
      alpha = {1'b0, alpha_exp[7:0], 23'd0};
    end else if (alpha_exp > -DIFF_W'(23)) begin
      alpha = {9'd0, 23'(23'd1 << (alpha_exp + DIFF_W'(22)))};
    end else begin
      alpha = '0;
    end
  end

  // Convert the new maximum to FP32
  assign mag_zeros = lead_zeros(mag_e13);
  assign mag_fraction = (MAG_W - 1)'(mag_e13 << mag_zeros);

  always_comb begin
    unique case (new_e13.m.cls)
      SMX_NAN:     m_fp = SMX_QNAN;
      SMX_POS_INF: m_fp = 32'h7F80_0000;
      SMX_NEG_INF: m_fp = 32'hFF80_0000;
      default: begin
        if (mag_e13 == '0) begin
          m_fp = '0;
        end else begin
          m_fp = {sign_e13, 8'(EXP_INT - 8'(mag_zeros)), mag_fraction};
        end
      end
    endcase
  end

  // Hold the side results beside the reciprocal
  always_ff @(posedge clk) begin
    if (enable) begin
      side_q <= {
        side_q[SIDE_DEPTH-2:0],
        dv_smx_side_t'{m: new_e13.m, d: new_e13.d, m_fp: m_fp, alpha: alpha}
      };
    end
  end

  assign stats_row_e20 = '{
          m: side_q[SIDE_DEPTH-1].m,
          m_fp: side_q[SIDE_DEPTH-1].m_fp,
          d: side_q[SIDE_DEPTH-1].d,
          alpha: side_q[SIDE_DEPTH-1].alpha,
          recip: recip_e20,
          invalid: (side_q[SIDE_DEPTH-1].d[30:23] == 8'hFF) && (side_q[SIDE_DEPTH-1].d[22:0] != '0)
      };

endmodule
