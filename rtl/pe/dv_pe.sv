// Processing element

module dv_pe
  import dv_pkg::*;
  import dv_pe_pkg::*;
#(
    parameter bit TRAINING = 1'b0
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic          [ 2:0] pe_col,
    input  dv_step_ctl_t         array_pe_ctl,
    input  dv_lane_step_t        array_pe_a,
    input  dv_a_ext_t            array_pe_a_ext,
    input  dv_lane_step_t        array_pe_b,
    input  logic          [31:0] array_pe_b_index,
    output dv_lane_step_t        pe_array_b_s0,
    output logic          [31:0] pe_array_b_index_s0,
    output logic                 pe_array_done_valid,
    output logic          [31:0] pe_array_phase0,
    output logic          [31:0] pe_array_phase1,
    input  logic                 array_pe_reload_valid,
    input  logic                 array_pe_drain_read,
    input  logic          [31:0] array_pe_reload_data
);

  dv_pe_ctl_t                                           step_ctl;
  dv_pe_mode_e                                          step_mode;
  dv_pe_fmt_sel_t                                       step_sel_a;
  dv_pe_fmt_sel_t                                       step_sel_b;
  logic                                                 entry_buffer;
  dv_lane_step_t                                        step_a;
  logic                                                 step_sparse_nan;
  logic            [   PE_SUBMULS-1:0][PE_NARROW_W-1:0] step_exp_a;
  logic            [   PE_SUBMULS-1:0][PE_NARROW_W-1:0] step_exp_b;
  dv_pe_wide_exp_t [PE_WIDE_ELEMS-1:0]                  step_wide_a;
  dv_pe_wide_exp_t [PE_WIDE_ELEMS-1:0]                  step_wide_b;
  logic            [     PE_EXP_W-1:0]                  step_dw_scale;

  dv_pe_ctl_t                                           ctl_s0;
  logic                                                 depthwise_s0;
  dv_pe_mode_e                                          mode_s0;
  dv_pe_fmt_sel_t                                       sel_a_s0;
  dv_pe_fmt_sel_t                                       sel_b_s0;
  dv_lane_step_t                                        a_s0;
  logic                                                 sparse_nan_s0;
  logic            [   PE_SUBMULS-1:0][PE_NARROW_W-1:0] exp_a_s0;
  logic            [   PE_SUBMULS-1:0][PE_NARROW_W-1:0] exp_b_s0;
  dv_pe_wide_exp_t [PE_WIDE_ELEMS-1:0]                  wide_a_s0;
  dv_pe_wide_exp_t [PE_WIDE_ELEMS-1:0]                  wide_b_s0;
  logic            [     PE_EXP_W-1:0]                  dw_scale_s0;

  dv_pe_ctl_t                                           dec_mul_ctl_s1;
  dv_pe_mode_e                                          dec_mul_mode_s1;
  logic            [   PE_SUBMULS-1:0][            3:0] dec_mul_sub_a_s1;
  logic            [   PE_SUBMULS-1:0][            3:0] dec_mul_sub_b_s1;
  logic            [     PE_SLOTS-1:0][   PE_EXP_W-1:0] dec_mul_code_s1;
  logic            [     PE_SLOTS-1:0]                  dec_mul_sign_s1;
  logic            [     PE_EXP_W-1:0]                  dec_mul_cmax_s1;
  logic            [     PE_EXP_W-1:0]                  dec_mul_cmax_pair;
  logic signed     [    PE_BEXP_W-1:0]                  dec_mul_sigma_s1;
  logic                                                 dec_mul_scale_nan_s1;
  dv_pe_spec_t                                          dec_mul_spec_s1;

  dv_pe_ctl_t                                           mul_tree_ctl_s2;
  dv_pe_mode_e                                          mul_tree_mode_s2;
  logic signed     [    PE_BEXP_W-1:0]                  mul_tree_sigma_s2;
  logic                                                 mul_tree_scale_nan_s2;
  dv_pe_spec_t                                          mul_tree_spec_s2;
  logic            [     PE_EXP_W-1:0]                  mul_tree_emax_s3;
  logic            [     PE_SLOTS-1:0][ PE_ALIGN_W-1:0] mul_tree_mag_s3;
  logic            [     PE_SLOTS-1:0]                  mul_tree_neg_s3;

  dv_pe_ctl_t                                           tree_acc_ctl_s4;
  logic signed     [    PE_BEXP_W-1:0]                  tree_acc_exp_s4;
  dv_pe_ctl_t                                           tree_acc_ctl_s5;
  dv_pe_fop_t                                           tree_acc_block_s5;

  // Classify the step's formats ahead of the decode stage; the inference
  // build never sees BF16
  always_comb begin
    step_sel_a = fmt_select(array_pe_ctl.fmt_a);
    step_sel_b = fmt_select(array_pe_ctl.fmt_b);
    step_sel_a.bf16 = TRAINING && step_sel_a.bf16;
    step_sel_b.bf16 = TRAINING && step_sel_b.bf16;
    if (array_pe_ctl.depthwise || step_sel_a.mxint8 || step_sel_a.bf16) begin
      step_mode = PE_MODE_8X8;
    end else if (step_sel_a.e2m1 && step_sel_b.e2m1 && !array_pe_ctl.sparse) begin
      step_mode = PE_MODE_2X2;
    end else begin
      step_mode = PE_MODE_4X4;
    end
  end

  // Select the A element of each stored value of a sparse step. Its 16
  // products then make an ordinary step, and E2M1 against E2M1 takes them
  // in 4x4 mode.
  dv_pe_sparse u_sparse (
      .pe_sparse_sparse  (array_pe_ctl.sparse),
      .pe_sparse_sel_a   (step_sel_a),
      .pe_sparse_pair_2x2(step_sel_a.e2m1 && step_sel_b.e2m1),
      .pe_sparse_a       (array_pe_a),
      .pe_sparse_a_ext   (array_pe_a_ext),
      .pe_sparse_index   (array_pe_b_index),
      .sparse_pe_a       (step_a),
      .sparse_pe_nan     (step_sparse_nan)
  );

  // Decode element exponents ahead of the operand registers, so that the
  // step maximum starts from registers that no format select drives
  dv_pe_exp u_exp_a (
      .pe_exp_depthwise(array_pe_ctl.depthwise),
      .pe_exp_col      (pe_col),
      .pe_exp_sel      (step_sel_a),
      .pe_exp_elems    (step_a.elems),
      .exp_pe_narrow   (step_exp_a),
      .exp_pe_wide     (step_wide_a)
  );

  dv_pe_exp u_exp_b (
      .pe_exp_depthwise(array_pe_ctl.depthwise),
      .pe_exp_col      (pe_col),
      .pe_exp_sel      (step_sel_b),
      .pe_exp_elems    (array_pe_b.elems),
      .exp_pe_narrow   (step_exp_b),
      .exp_pe_wide     (step_wide_b)
  );

  // Both scales of a depthwise MX step enter its product exponent
  always_comb begin
    if (array_pe_ctl.depthwise && !step_sel_a.bf16) begin
      step_dw_scale = PE_EXP_W'(array_pe_a.scale) + PE_EXP_W'(array_pe_b.scale)
                    - PE_EXP_W'(2 * E8M0_BIAS);
    end else begin
      step_dw_scale = '0;
    end
  end

  // Give a tile the buffer that the previous tile did not use
  always_comb begin
    step_ctl.valid = array_pe_ctl.valid;
    step_ctl.block_first = array_pe_ctl.block_first;
    step_ctl.block_last = array_pe_ctl.block_last;
    step_ctl.tile_first = array_pe_ctl.tile_first;
    step_ctl.tile_last = array_pe_ctl.tile_last;
    step_ctl.acc_load = array_pe_ctl.acc_load;
    step_ctl.buffer = array_pe_ctl.tile_first ? !entry_buffer : entry_buffer;
  end

  // Stage 0 registers; B also feeds the PE below
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_s0 <= '0;
      entry_buffer <= 1'b1;
    end else begin
      ctl_s0.valid <= array_pe_ctl.valid;
      if (array_pe_ctl.valid) begin
        ctl_s0 <= step_ctl;
        entry_buffer <= step_ctl.buffer;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (array_pe_ctl.valid) begin
      depthwise_s0 <= array_pe_ctl.depthwise;
      mode_s0 <= step_mode;
      sel_a_s0 <= step_sel_a;
      sel_b_s0 <= step_sel_b;
      a_s0 <= step_a;
      sparse_nan_s0 <= step_sparse_nan;
      exp_a_s0 <= step_exp_a;
      exp_b_s0 <= step_exp_b;
      wide_a_s0 <= step_wide_a;
      wide_b_s0 <= step_wide_b;
      dw_scale_s0 <= step_dw_scale;
      pe_array_b_s0 <= array_pe_b;
      pe_array_b_index_s0 <= array_pe_b_index;
    end
  end

  // Stage 1: decode
  dv_pe_dec #(
      .TRAINING(TRAINING)
  ) u_dec (
      .clk                 (clk),
      .rst_n               (rst_n),
      .pe_col              (pe_col),
      .pe_dec_ctl_s0       (ctl_s0),
      .pe_dec_depthwise_s0 (depthwise_s0),
      .pe_dec_mode_s0      (mode_s0),
      .pe_dec_sel_a_s0     (sel_a_s0),
      .pe_dec_sel_b_s0     (sel_b_s0),
      .pe_dec_a_s0         (a_s0),
      .pe_dec_b_s0         (pe_array_b_s0),
      .pe_dec_exp_a_s0     (exp_a_s0),
      .pe_dec_exp_b_s0     (exp_b_s0),
      .pe_dec_wide_a_s0    (wide_a_s0),
      .pe_dec_wide_b_s0    (wide_b_s0),
      .pe_dec_dw_scale_s0  (dw_scale_s0),
      .pe_dec_sparse_nan_s0(sparse_nan_s0),
      .dec_mul_ctl_s1      (dec_mul_ctl_s1),
      .dec_mul_mode_s1     (dec_mul_mode_s1),
      .dec_mul_sub_a_s1    (dec_mul_sub_a_s1),
      .dec_mul_sub_b_s1    (dec_mul_sub_b_s1),
      .dec_mul_code_s1     (dec_mul_code_s1),
      .dec_mul_sign_s1     (dec_mul_sign_s1),
      .dec_mul_cmax_s1     (dec_mul_cmax_s1),
      .dec_mul_cmax_pair   (dec_mul_cmax_pair),
      .dec_mul_sigma_s1    (dec_mul_sigma_s1),
      .dec_mul_scale_nan_s1(dec_mul_scale_nan_s1),
      .dec_mul_spec_s1     (dec_mul_spec_s1)
  );

  // Stages 2 and 3: multiply and align
  dv_pe_mul u_mul (
      .clk                  (clk),
      .rst_n                (rst_n),
      .dec_mul_ctl_s1       (dec_mul_ctl_s1),
      .dec_mul_mode_s1      (dec_mul_mode_s1),
      .dec_mul_sub_a_s1     (dec_mul_sub_a_s1),
      .dec_mul_sub_b_s1     (dec_mul_sub_b_s1),
      .dec_mul_code_s1      (dec_mul_code_s1),
      .dec_mul_sign_s1      (dec_mul_sign_s1),
      .dec_mul_cmax_s1      (dec_mul_cmax_s1),
      .dec_mul_cmax_pair    (dec_mul_cmax_pair),
      .dec_mul_sigma_s1     (dec_mul_sigma_s1),
      .dec_mul_scale_nan_s1 (dec_mul_scale_nan_s1),
      .dec_mul_spec_s1      (dec_mul_spec_s1),
      .mul_tree_ctl_s2      (mul_tree_ctl_s2),
      .mul_tree_mode_s2     (mul_tree_mode_s2),
      .mul_tree_sigma_s2    (mul_tree_sigma_s2),
      .mul_tree_scale_nan_s2(mul_tree_scale_nan_s2),
      .mul_tree_spec_s2     (mul_tree_spec_s2),
      .mul_tree_emax_s3     (mul_tree_emax_s3),
      .mul_tree_mag_s3      (mul_tree_mag_s3),
      .mul_tree_neg_s3      (mul_tree_neg_s3)
  );

  // Stages 3 to 5: reduce, block sum, normalize
  dv_pe_tree u_tree (
      .clk                  (clk),
      .rst_n                (rst_n),
      .mul_tree_ctl_s2      (mul_tree_ctl_s2),
      .mul_tree_mode_s2     (mul_tree_mode_s2),
      .mul_tree_sigma_s2    (mul_tree_sigma_s2),
      .mul_tree_scale_nan_s2(mul_tree_scale_nan_s2),
      .mul_tree_spec_s2     (mul_tree_spec_s2),
      .mul_tree_emax_s3     (mul_tree_emax_s3),
      .mul_tree_mag_s3      (mul_tree_mag_s3),
      .mul_tree_neg_s3      (mul_tree_neg_s3),
      .tree_acc_ctl_s4      (tree_acc_ctl_s4),
      .tree_acc_exp_s4      (tree_acc_exp_s4),
      .tree_acc_ctl_s5      (tree_acc_ctl_s5),
      .tree_acc_block_s5    (tree_acc_block_s5)
  );

  // Accumulator loop; a reload goes to the buffer of the next tile to enter
  dv_pe_acc u_acc (
      .clk                  (clk),
      .rst_n                (rst_n),
      .tree_acc_ctl_s4      (tree_acc_ctl_s4),
      .tree_acc_exp_s4      (tree_acc_exp_s4),
      .tree_acc_ctl_s5      (tree_acc_ctl_s5),
      .tree_acc_block_s5    (tree_acc_block_s5),
      .array_pe_reload_valid(array_pe_reload_valid),
      .array_pe_reload_data (array_pe_reload_data),
      .pe_acc_reload_buffer (!entry_buffer),
      .array_pe_drain_read  (array_pe_drain_read),
      .pe_array_done_valid  (pe_array_done_valid),
      .pe_array_phase0      (pe_array_phase0),
      .pe_array_phase1      (pe_array_phase1)
  );

endmodule
