// Softmax reciprocal of the normalizer

module dv_smx_recip
  import dv_smx_pkg::*;
#(
    parameter int unsigned TAG_W = 1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             enable,
    input  logic             recip_valid_r0,
    input  logic [     31:0] recip_d_r0,
    input  logic [TAG_W-1:0] recip_tag_r0,
    output logic             recip_valid_r8,
    output logic [     31:0] recip_value_r8,
    output logic [TAG_W-1:0] recip_tag_r8
);

  localparam int unsigned STAGES = RECIP_LAT;
  localparam int unsigned SEED_W = 10;
  localparam int unsigned E1_W = 18;
  localparam int unsigned X1_W = 18;
  localparam int unsigned E2_W = 16;
  localparam int unsigned F1_W = 25;
  localparam int unsigned P1_W = SEED_W + F1_W;
  localparam int unsigned P2_W = X1_W + E2_W;
  localparam int unsigned S2_W = 46;
  localparam int unsigned G_W = 25;
  localparam int unsigned REM_W = 26;
  localparam logic [7:0] EXP_HUGE = 8'd253;

  typedef enum logic [1:0] {
    KIND_NORMAL = 2'd0,
    KIND_ZERO   = 2'd1,
    KIND_SIGNED = 2'd2,
    KIND_NAN    = 2'd3
  } dv_recip_kind_e;

  // Operand as it travels down the pipeline
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    dv_recip_kind_e   kind;
    logic             sign;
    logic [7:0]       exp;
    logic [23:0]      sig;
  } dv_recip_op_t;

  logic         [STAGES-1:0] valid_q;
  dv_recip_op_t [STAGES-2:0] op_q;

  dv_recip_op_t              op_r0;
  logic         [SEED_W-1:0] seed;
  logic         [      24:0] product1;

  logic         [SEED_W-1:0] x0_r1;
  logic         [  F1_W-1:0] factor1_r1;

  logic         [  X1_W-1:0] x1_r2;
  logic         [  E2_W-1:0] product2;

  logic         [  X1_W-1:0] x1_r3;
  logic         [  E2_W-1:0] e2_bias_r3;

  logic         [  X1_W-1:0] x1_r4;
  logic         [  P2_W-1:0] rows2       [E2_W];
  logic         [  P2_W-1:0] rows2_sum;
  logic         [  P2_W-1:0] rows2_carry;
  logic         [  P2_W-1:0] sum2_r4;
  logic         [  P2_W-1:0] carry2_r4;
  logic         [   G_W-1:0] g;

  logic         [   G_W-1:0] g_r5;
  logic         [   G_W-1:0] g_r6;
  logic         [ REM_W-1:0] low_r6;
  logic         [ REM_W-1:0] remainder;

  logic         [   G_W-1:0] g_r7;
  logic                      step_r7;
  logic         [      30:0] packed_sum;
  logic         [      31:0] result;

  // Classify the normalizer
  always_comb begin
    op_r0.tag  = recip_tag_r0;
    op_r0.sign = recip_d_r0[31];
    op_r0.exp  = recip_d_r0[30:23];
    op_r0.sig  = {1'b1, recip_d_r0[22:0]};
    if ((recip_d_r0[30:23] == 8'hFF) && (recip_d_r0[22:0] != '0)) begin
      op_r0.kind = KIND_NAN;
    end else if (recip_d_r0[30:23] == '0) begin
      op_r0.kind = KIND_ZERO;
    end else if (recip_d_r0[30:23] >= EXP_HUGE) begin
      op_r0.kind = KIND_SIGNED;
    end else begin
      op_r0.kind = KIND_NORMAL;
    end
  end

  // Seed, then e1 = 1 - m * x0 from m cut to 14 fraction bits
  dv_smx_recip_table u_table (
      .index(recip_d_r0[22:16]),
      .seed (seed)
  );

  assign product1 = 25'(op_r0.sig[23:9] * seed);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (enable) begin
      valid_q <= {valid_q[STAGES-2:0], recip_valid_r0};
    end
  end

  // Keep 1 + e1 as 2^24 + e1, which needs no adder for an 18-bit e1
  always_ff @(posedge clk) begin
    if (enable) begin
      op_q       <= {op_q[STAGES-3:0], op_r0};
      x0_r1      <= seed;
      factor1_r1 <= {product1[E1_W-1], {(F1_W - 1 - E1_W) {!product1[E1_W-1]}}, E1_W'(~product1)};
    end
  end

  // First step, x1 = x0 * (1 + e1) as one unsigned product, because a signed multiply followed
  // by an add missed the clock in the full-size synthesis
  always_ff @(posedge clk) begin
    if (enable) begin
      x1_r2 <= X1_W'((P1_W'(x0_r1) * P1_W'(factor1_r1)) >> 16);
    end
  end

  // e2 = 1 - m * x1, kept as e2 + 2^15 so that the next product is unsigned
  assign product2 = E2_W'((42'(op_q[1].sig) * 42'(x1_r2)) >> 13);

  always_ff @(posedge clk) begin
    if (enable) begin
      x1_r3      <= x1_r2;
      e2_bias_r3 <= {product2[E2_W-1], ~product2[E2_W-2:0]};
    end
  end

  // Second step, x2 = x1 + x1 * e2. The product x1 * (e2 + 2^15) is kept in carry-save form,
  // and its carry chain joins the sum in the next stage.
  always_comb begin
    for (int row = 0; row < E2_W; row++) begin
      rows2[row] = e2_bias_r3[row] ? (P2_W'(x1_r3) << row) : '0;
    end
  end

  dv_vec_csa #(
      .ROWS (E2_W),
      .WIDTH(P2_W)
  ) u_csa2 (
      .csa_rows (rows2),
      .csa_sum  (rows2_sum),
      .csa_carry(rows2_carry)
  );

  always_ff @(posedge clk) begin
    if (enable) begin
      x1_r4     <= x1_r3;
      sum2_r4   <= rows2_sum;
      carry2_r4 <= rows2_carry;
    end
  end

  // Sum the second step as x1 * 2^28 + x1 * (e2 + 2^15) - x1 * 2^15, then g estimates
  // floor(2^48 / M) or one less. The product fits its 34 bits, so the carry out of the
  // carry-save pair is dropped.
  assign g = G_W'(({x1_r4, 28'd0} + S2_W'(P2_W'(sum2_r4 + carry2_r4)) - S2_W'({x1_r4, 15'd0})) >> 21);

  always_ff @(posedge clk) begin
    if (enable) begin
      g_r5 <= g;
    end
  end

  // Remainder 2^48 - M * g, in [0, 2M), from the low bits of the product
  always_ff @(posedge clk) begin
    if (enable) begin
      g_r6   <= g_r5;
      low_r6 <= REM_W'(op_q[4].sig * g_r5);
    end
  end

  assign remainder = -low_r6;

  always_ff @(posedge clk) begin
    if (enable) begin
      g_r7    <= g_r6;
      step_r7 <= (remainder >= REM_W'(op_q[5].sig));
    end
  end

  // Round floor(2^48 / M) to RNE(2^47 / M), which is never a tie, and pack it under the
  // exponent 253 - E. A significand of 2^24 (M = 2^23) carries into the exponent.
  assign packed_sum = 31'(({1'b0, 8'(8'd252 - op_q[6].exp), 24'd0} + 33'(g_r7) + 33'(step_r7) +
                       33'd1) >> 1);

  always_comb begin
    unique case (op_q[6].kind)
      KIND_NAN:    result = SMX_QNAN;
      KIND_ZERO:   result = 32'd0;
      KIND_SIGNED: result = {op_q[6].sign, 31'd0};
      default:     result = {op_q[6].sign, packed_sum};
    endcase
  end

  always_ff @(posedge clk) begin
    if (enable) begin
      recip_value_r8 <= result;
      recip_tag_r8   <= op_q[6].tag;
    end
  end

  assign recip_valid_r8 = valid_q[STAGES-1];

endmodule
