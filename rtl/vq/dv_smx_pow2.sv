// Softmax power of two, one lane

module dv_smx_pow2
  import dv_smx_pkg::*;
#(
    parameter int unsigned TAG_W = 8
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    enable,
    input  logic                    pow2_valid_w0,
    input  logic                    pow2_zero_w0,
    input  logic signed [  T_W-1:0] pow2_t_w0,
    input  logic        [TAG_W-1:0] pow2_tag_w0,
    output logic                    pow2_valid_w4,
    output dv_smx_pow_t             pow2_pow_w4,
    output logic        [TAG_W-1:0] pow2_tag_w4
);

  localparam int unsigned FRAC = Y_FRAC;
  localparam int unsigned SEG_W = 6;
  localparam int unsigned H_W = FRAC - SEG_W;
  localparam int unsigned N_W = T_W - FRAC;
  localparam int unsigned COEF_W = 31;
  localparam int unsigned C2_W = 29;
  localparam int unsigned ACC_W = 56;
  localparam int unsigned OUT_SHIFT = 7;

  logic signed [      N_W-1:0] n;
  logic        [    SEG_W-1:0] segment;
  logic        [      H_W-1:0] h;
  logic        [   COEF_W-1:0] coef0;
  logic        [   COEF_W-1:0] coef1;
  logic        [     C2_W-1:0] coef2;
  logic        [    ACC_W-1:0] rows1       [H_W+1];
  logic        [    ACC_W-1:0] rows1_sum;
  logic        [    ACC_W-1:0] rows1_carry;

  logic        [          3:0] valid_q;
  logic        [    TAG_W-1:0] tag_q       [    4];
  logic                        zero_q      [    3];
  logic        [POW_EXP_W-1:0] exp_q       [    3];
  logic        [      H_W-1:0] h_q         [    2];
  logic        [   COEF_W-1:0] coef0_q     [    2];
  logic        [    ACC_W-1:0] sum1_w1;
  logic        [    ACC_W-1:0] carry1_w1;

  // Only the integer part of each Horner step is kept
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [    ACC_W-1:0] step1;
  logic        [    ACC_W-1:0] step0;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [   COEF_W-1:0] p1_w2;
  logic        [    ACC_W-1:0] rows0       [H_W+1];
  logic        [    ACC_W-1:0] rows0_sum;
  logic        [    ACC_W-1:0] rows0_carry;
  logic        [    ACC_W-1:0] sum0_w3;
  logic        [    ACC_W-1:0] carry0_w3;

  // Split T into n and the fraction u
  assign n = pow2_t_w0[T_W-1:FRAC];
  assign segment = pow2_t_w0[FRAC-1:H_W];
  assign h = pow2_t_w0[H_W-1:0];

  dv_smx_pow2_table u_table (
      .segment(segment),
      .coef0  (coef0),
      .coef1  (coef1),
      .coef2  (coef2)
  );

  // Evaluate C1 + C2 * h / 2^24. C1 enters the tree shifted up by 24, so the floor of the
  // step is the upper part of the sum.
  always_comb begin
    for (int row = 0; row < H_W; row++) begin
      rows1[row] = h[row] ? (ACC_W'(coef2) << row) : '0;
    end
    rows1[H_W] = ACC_W'(coef1) << FRAC;
  end

  dv_vec_csa #(
      .ROWS (H_W + 1),
      .WIDTH(ACC_W)
  ) u_csa1 (
      .csa_rows (rows1),
      .csa_sum  (rows1_sum),
      .csa_carry(rows1_carry)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (enable) begin
      valid_q <= {valid_q[2:0], pow2_valid_w0};
    end
  end

  always_ff @(posedge clk) begin
    if (enable) begin
      tag_q[0]   <= pow2_tag_w0;
      zero_q[0]  <= pow2_zero_w0 || (n < N_W'(POW_N_MIN));
      exp_q[0]   <= n[POW_EXP_W-1:0];
      h_q[0]     <= h;
      coef0_q[0] <= coef0;
      sum1_w1    <= rows1_sum;
      carry1_w1  <= rows1_carry;
      for (int i = 1; i < 4; i++) begin
        tag_q[i] <= tag_q[i-1];
      end
      for (int i = 1; i < 3; i++) begin
        zero_q[i] <= zero_q[i-1];
        exp_q[i]  <= exp_q[i-1];
      end
      h_q[1]     <= h_q[0];
      coef0_q[1] <= coef0_q[0];
    end
  end

  // Take p1
  assign step1 = sum1_w1 + carry1_w1;

  always_ff @(posedge clk) begin
    if (enable) begin
      p1_w2 <= step1[FRAC+:COEF_W];
    end
  end

  // Evaluate C0 + p1 * h / 2^24
  always_comb begin
    for (int row = 0; row < H_W; row++) begin
      rows0[row] = h_q[1][row] ? (ACC_W'(p1_w2) << row) : '0;
    end
    rows0[H_W] = ACC_W'(coef0_q[1]) << FRAC;
  end

  dv_vec_csa #(
      .ROWS (H_W + 1),
      .WIDTH(ACC_W)
  ) u_csa0 (
      .csa_rows (rows0),
      .csa_sum  (rows0_sum),
      .csa_carry(rows0_carry)
  );

  always_ff @(posedge clk) begin
    if (enable) begin
      sum0_w3   <= rows0_sum;
      carry0_w3 <= rows0_carry;
    end
  end

  // Take P from p0
  assign step0 = sum0_w3 + carry0_w3;

  always_ff @(posedge clk) begin
    if (enable) begin
      pow2_pow_w4.zero <= zero_q[2];
      pow2_pow_w4.sig  <= step0[FRAC+OUT_SHIFT+:POW_W];
      pow2_pow_w4.exp  <= exp_q[2];
    end
  end

  assign pow2_valid_w4 = valid_q[3];
  assign pow2_tag_w4   = tag_q[3];

endmodule
