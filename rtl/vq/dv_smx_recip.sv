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
    output logic             recip_valid_r7,
    output logic [     31:0] recip_value_r7,
    output logic [TAG_W-1:0] recip_tag_r7
);

  localparam int unsigned STAGES = RECIP_LAT;
  localparam int unsigned SEED_W = 10;
  localparam int unsigned E1_W = 18;
  localparam int unsigned X1_W = 18;
  localparam int unsigned E2_W = 16;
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

  logic         [     STAGES-1:0] valid_q;
  dv_recip_op_t [     STAGES-2:0] op_q;

  dv_recip_op_t                   op_r0;
  logic         [     SEED_W-1:0] seed;
  logic         [           24:0] product1;

  logic         [     SEED_W-1:0] x0_r1;
  logic signed  [       E1_W-1:0] e1_r1;
  logic signed  [SEED_W+E1_W-1:0] correction1;

  logic         [       X1_W-1:0] x1_r2;
  logic         [       E2_W-1:0] product2;

  logic         [       X1_W-1:0] x1_r3;
  logic signed  [       E2_W-1:0] e2_r3;
  logic signed  [  X1_W+E2_W-1:0] correction2;
  logic         [        G_W-1:0] g;

  logic         [        G_W-1:0] g_r4;
  logic         [        G_W-1:0] g_r5;
  logic         [      REM_W-1:0] low_r5;
  logic         [      REM_W-1:0] remainder;

  logic         [        G_W-1:0] g_r6;
  logic                           step_r6;
  logic         [           30:0] packed_sum;
  logic         [           31:0] result;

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

  always_ff @(posedge clk) begin
    if (enable) begin
      op_q  <= {op_q[STAGES-3:0], op_r0};
      x0_r1 <= seed;
      e1_r1 <= E1_W'(~product1);
    end
  end

  // First step, x1 = x0 + x0 * e1
  assign correction1 = signed'({1'b0, x0_r1}) * e1_r1;

  always_ff @(posedge clk) begin
    if (enable) begin
      x1_r2 <= X1_W'({x0_r1, 8'd0} + X1_W'(correction1 >>> 16));
    end
  end

  // e2 = 1 - m * x1
  assign product2 = E2_W'((42'(op_q[1].sig) * 42'(x1_r2)) >> 13);

  always_ff @(posedge clk) begin
    if (enable) begin
      x1_r3 <= x1_r2;
      e2_r3 <= ~product2;
    end
  end

  // Second step, x2 = x1 + x1 * e2, then g estimates floor(2^48 / M) or one less
  assign correction2 = signed'({1'b0, x1_r3}) * e2_r3;
  assign g = G_W'(({x1_r3, 9'd0} + 27'(correction2 >>> 19)) >> 2);

  always_ff @(posedge clk) begin
    if (enable) begin
      g_r4 <= g;
    end
  end

  // Remainder 2^48 - M * g, in [0, 2M), from the low bits of the product
  always_ff @(posedge clk) begin
    if (enable) begin
      g_r5   <= g_r4;
      low_r5 <= REM_W'(op_q[3].sig * g_r4);
    end
  end

  assign remainder = -low_r5;

  always_ff @(posedge clk) begin
    if (enable) begin
      g_r6    <= g_r5;
      step_r6 <= (remainder >= REM_W'(op_q[4].sig));
    end
  end

  // Round floor(2^48 / M) to RNE(2^47 / M), which is never a tie, and pack it under the
  // exponent 253 - E. A significand of 2^24 (M = 2^23) carries into the exponent.
  assign packed_sum = 31'(({1'b0, 8'(8'd252 - op_q[5].exp), 24'd0} + 33'(g_r6) + 33'(step_r6) +
                       33'd1) >> 1);

  always_comb begin
    unique case (op_q[5].kind)
      KIND_NAN:    result = SMX_QNAN;
      KIND_ZERO:   result = 32'd0;
      KIND_SIGNED: result = {op_q[5].sign, 31'd0};
      default:     result = {op_q[5].sign, packed_sum};
    endcase
  end

  always_ff @(posedge clk) begin
    if (enable) begin
      recip_value_r7 <= result;
      recip_tag_r7   <= op_q[5].tag;
    end
  end

  assign recip_valid_r7 = valid_q[STAGES-1];

endmodule
