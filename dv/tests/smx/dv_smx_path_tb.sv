// Softmax element path test wrapper

module dv_smx_path_tb
  import dv_smx_pkg::*;
#(
    parameter int unsigned TAG_W = 8
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    enable,
    // Scale constant
    input  logic                    const_valid_in,
    input  logic [            31:0] const_scale_in,
    input  logic [       TAG_W-1:0] const_tag_in,
    output logic                    const_valid_out,
    output logic                    const_zero_out,
    output logic                    const_sign_out,
    output logic [            31:0] const_sig_out,
    output logic [             9:0] const_exp_out,
    output logic [       TAG_W-1:0] const_tag_out,
    // Chunk in
    input  logic                    valid_in,
    input  logic                    pass_in,
    input  logic [SMX_LANES*32-1:0] score_in,
    input  logic [   SMX_LANES-1:0] masked_in,
    input  logic                    c_zero_in,
    input  logic                    c_sign_in,
    input  logic [            31:0] c_sig_in,
    input  logic [             9:0] c_exp_in,
    input  logic [             1:0] max_class_in,
    input  logic [         M_W-1:0] max_value_in,
    input  logic [            31:0] recip_in,
    input  logic                    norm_in,
    input  logic                    row_nan_in,
    input  logic [       TAG_W-1:0] tag_in,
    // Chunk out
    output logic                    valid_out,
    output logic                    pass_out,
    output logic [       TAG_W-1:0] tag_out,
    output logic [             1:0] pair_class_out,
    output logic [         M_W-1:0] pair_value_out,
    output logic [            31:0] pair_d_out,
    output logic [SMX_LANES*32-1:0] result_out
);

  dv_smx_const_t        c;
  dv_smx_max_t          row_max;
  logic          [31:0] score   [SMX_LANES];
  dv_smx_const_t        const_c;
  dv_smx_pair_t         pair;
  logic          [31:0] result  [SMX_LANES];

  assign c = '{zero: c_zero_in, sign: c_sign_in, sig: c_sig_in, exp: c_exp_in};
  assign row_max = '{cls: dv_smx_class_e'(max_class_in), value: max_value_in};

  for (genvar l = 0; l < SMX_LANES; l++) begin : g_lane
    assign score[l] = score_in[32*l+:32];
    assign result_out[32*l+:32] = result[l];
  end

  dv_smx_const #(
      .TAG_W(TAG_W)
  ) u_const (
      .clk           (clk),
      .rst_n         (rst_n),
      .enable        (enable),
      .const_valid_k0(const_valid_in),
      .const_scale_k0(const_scale_in),
      .const_tag_k0  (const_tag_in),
      .const_valid_k5(const_valid_out),
      .const_c_k5    (const_c),
      .const_tag_k5  (const_tag_out)
  );

  assign const_zero_out = const_c.zero;
  assign const_sign_out = const_c.sign;
  assign const_sig_out  = const_c.sig;
  assign const_exp_out  = const_c.exp;

  dv_smx_path #(
      .TAG_W(TAG_W)
  ) u_path (
      .clk            (clk),
      .rst_n          (rst_n),
      .enable         (enable),
      .path_valid_p0  (valid_in),
      .path_pass_p0   (pass_in),
      .path_score_p0  (score),
      .path_masked_p0 (masked_in),
      .path_c_p0      (c),
      .path_max_p0    (row_max),
      .path_recip_p0  (recip_in),
      .path_norm_p0   (norm_in),
      .path_row_nan_p0(row_nan_in),
      .path_tag_p0    (tag_in),
      .path_valid_p15 (valid_out),
      .path_pass_p15  (pass_out),
      .path_tag_p15   (tag_out),
      .path_pair_p15  (pair),
      .path_result_p15(result)
  );

  assign pair_class_out = pair.m.cls;
  assign pair_value_out = pair.m.value;
  assign pair_d_out     = pair.d;

endmodule
