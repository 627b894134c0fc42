// Softmax scale constant

module dv_smx_const
  import dv_smx_pkg::*;
#(
    parameter int unsigned TAG_W = 8
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      enable,
    input  logic                      const_valid_k0,
    input  logic          [     31:0] const_scale_k0,
    input  logic          [TAG_W-1:0] const_tag_k0,
    output logic                      const_valid_k5,
    output dv_smx_const_t             const_c_k5,
    output logic          [TAG_W-1:0] const_tag_k5
);

  localparam int unsigned SIG_W = 24;
  localparam int unsigned PROD_W = 56;
  localparam int unsigned C_W = 32;
  localparam int unsigned GUARD = PROD_W - C_W - 1;
  // c = S * L * 2^(E - 181); with the product's top bit at 55 that is sig * 2^(E - 157)
  localparam logic signed [9:0] EXP_BIAS = 10'sd157;

  // Count leading zeros of a 56-bit product
  function automatic logic [5:0] lead_zeros(logic [PROD_W-1:0] value);
    logic [63:0] word;
    logic [ 5:0] count;
    word = {value, 8'hFF};
    count[5] = (word[63:32] == '0);
    word = count[5] ? {word[31:0], 32'h0} : word;
    count[4] = (word[63:48] == '0);
    word = count[4] ? {word[47:0], 16'h0} : word;
    count[3] = (word[63:56] == '0);
    word = count[3] ? {word[55:0], 8'h0} : word;
    count[2] = (word[63:60] == '0);
    word = count[2] ? {word[59:0], 4'h0} : word;
    count[1] = (word[63:62] == '0);
    word = count[1] ? {word[61:0], 2'h0} : word;
    count[0] = !word[63];
    return count;
  endfunction

  logic        [       7:0] exp_field;
  logic        [ SIG_W-1:0] sig;
  logic        [PROD_W-1:0] rows       [SIG_W];
  logic        [PROD_W-1:0] rows_sum;
  logic        [PROD_W-1:0] rows_carry;

  logic        [       4:0] valid_q;
  logic        [ TAG_W-1:0] tag_q      [    5];
  logic                     zero_q     [    4];
  logic                     sign_q     [    4];
  logic        [       7:0] exp_k1;
  logic        [       7:0] exp_k2;
  logic        [       7:0] exp_k3;
  logic        [PROD_W-1:0] sum_k1;
  logic        [PROD_W-1:0] carry_k1;
  logic        [PROD_W-1:0] prod_k2;
  logic        [PROD_W-1:0] prod_k3;
  logic        [       5:0] shift_k3;

  logic        [PROD_W-1:0] frame;
  logic        [   C_W-1:0] sig_k4;
  logic                     guard_k4;
  logic                     sticky_k4;
  logic signed [       9:0] exp_k4;

  logic                     round_up;
  logic        [     C_W:0] rounded;

  // Split the scale
  assign exp_field = const_scale_k0[30:23];
  assign sig = {(exp_field != '0), const_scale_k0[22:0]};

  // Multiply the significand by log2(e)
  always_comb begin
    for (int row = 0; row < SIG_W; row++) begin
      rows[row] = sig[row] ? (PROD_W'(LOG2E) << row) : '0;
    end
  end

  dv_vec_csa #(
      .ROWS (SIG_W),
      .WIDTH(PROD_W)
  ) u_csa (
      .csa_rows (rows),
      .csa_sum  (rows_sum),
      .csa_carry(rows_carry)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (enable) begin
      valid_q <= {valid_q[3:0], const_valid_k0};
    end
  end

  always_ff @(posedge clk) begin
    if (enable) begin
      tag_q[0]  <= const_tag_k0;
      zero_q[0] <= (const_scale_k0[30:0] == '0);
      sign_q[0] <= const_scale_k0[31];
      exp_k1    <= (exp_field == '0) ? 8'd1 : exp_field;
      sum_k1    <= rows_sum;
      carry_k1  <= rows_carry;
      for (int i = 1; i < 5; i++) begin
        tag_q[i] <= tag_q[i-1];
      end
      for (int i = 1; i < 4; i++) begin
        zero_q[i] <= zero_q[i-1];
        sign_q[i] <= sign_q[i-1];
      end
    end
  end

  // Add the rows
  always_ff @(posedge clk) begin
    if (enable) begin
      prod_k2 <= sum_k1 + carry_k1;
      exp_k2  <= exp_k1;
    end
  end

  // Count the leading zeros. A subnormal scale leaves up to 24.
  always_ff @(posedge clk) begin
    if (enable) begin
      prod_k3  <= prod_k2;
      shift_k3 <= lead_zeros(prod_k2);
      exp_k3   <= exp_k2;
    end
  end

  // Bring the top bit to 55
  assign frame = prod_k3 << shift_k3;

  always_ff @(posedge clk) begin
    if (enable) begin
      sig_k4    <= frame[PROD_W-1-:C_W];
      guard_k4  <= frame[GUARD];
      sticky_k4 <= (frame[GUARD-1:0] != '0);
      exp_k4    <= signed'({2'b00, exp_k3}) - signed'({4'b0000, shift_k3}) - EXP_BIAS;
    end
  end

  // Round to 32 significant bits, ties to even
  assign round_up = guard_k4 && (sticky_k4 || sig_k4[0]);
  assign rounded  = {1'b0, sig_k4} + (C_W + 1)'(round_up);

  always_ff @(posedge clk) begin
    if (enable) begin
      const_c_k5.zero <= zero_q[3];
      const_c_k5.sign <= sign_q[3];
      const_c_k5.sig  <= rounded[C_W] ? {1'b1, (C_W - 1)'(0)} : rounded[C_W-1:0];
      const_c_k5.exp  <= rounded[C_W] ? exp_k4 + 10'sd1 : exp_k4;
    end
  end

  assign const_valid_k5 = valid_q[4];
  assign const_tag_k5   = tag_q[4];

endmodule
