// PE testbench top: one PE with flat ports and a drain adder

module dv_pe_tb
  import dv_pkg::*;
#(
    parameter bit TRAINING = 1'b1
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic [  2:0] pe_col,
    input  logic         step_valid,
    input  logic [  3:0] step_fmt_a,
    input  logic [  3:0] step_fmt_b,
    input  logic         step_depthwise,
    input  logic         step_acc_load,
    input  logic         step_block_first,
    input  logic         step_block_last,
    input  logic         step_tile_first,
    input  logic         step_tile_last,
    input  logic         step_sparse,
    input  logic [127:0] a_elems,
    input  logic [  7:0] a_scale,
    input  logic [127:0] a_elems_hi,
    input  logic [ 31:0] a_special,
    input  logic [127:0] b_elems,
    input  logic [  7:0] b_scale,
    input  logic [ 31:0] b_index,
    input  logic         reload_valid,
    input  logic [ 31:0] reload_data,
    input  logic         drain_read,
    output logic [127:0] b_s0_elems,
    output logic [  7:0] b_s0_scale,
    output logic [ 31:0] b_s0_index,
    output logic         done_valid,
    output logic [ 31:0] phase0,
    output logic [ 31:0] phase1,
    output logic         sum_valid,
    output logic [ 31:0] sum,
    input  logic         fadd_valid,
    input  logic [ 31:0] fadd_a,
    input  logic [ 31:0] fadd_b,
    output logic         fadd_sum_valid,
    output logic [ 31:0] fadd_sum
);

  dv_step_ctl_t  step;
  dv_lane_step_t a_step;
  dv_a_ext_t     a_ext;
  dv_lane_step_t b_step;
  dv_lane_step_t b_step_s0;
  logic          drain_read_q;

  always_comb begin
    step.valid = step_valid;
    step.fmt_a = dv_fmt_e'(step_fmt_a);
    step.fmt_b = dv_fmt_e'(step_fmt_b);
    step.depthwise = step_depthwise;
    step.acc_load = step_acc_load;
    step.block_first = step_block_first;
    step.block_last = step_block_last;
    step.tile_first = step_tile_first;
    step.tile_last = step_tile_last;
    step.sparse = step_sparse;
    a_step.elems = a_elems;
    a_step.scale = a_scale;
    a_ext.elems_hi = a_elems_hi;
    a_ext.special = a_special;
    b_step.elems = b_elems;
    b_step.scale = b_scale;
  end

  dv_pe #(
      .TRAINING(TRAINING)
  ) u_pe (
      .clk                  (clk),
      .rst_n                (rst_n),
      .pe_col               (pe_col),
      .array_pe_ctl         (step),
      .array_pe_a           (a_step),
      .array_pe_a_ext       (a_ext),
      .array_pe_b           (b_step),
      .array_pe_b_index     (b_index),
      .pe_array_b_s0        (b_step_s0),
      .pe_array_b_index_s0  (b_s0_index),
      .pe_array_done_valid  (done_valid),
      .pe_array_phase0      (phase0),
      .pe_array_phase1      (phase1),
      .array_pe_reload_valid(reload_valid),
      .array_pe_drain_read  (drain_read_q),
      .array_pe_reload_data (reload_data)
  );

  // Register the read strobe as the array drain does
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_read_q <= 1'b0;
    end else begin
      drain_read_q <= drain_read;
    end
  end

  assign b_s0_elems = b_step_s0.elems;
  assign b_s0_scale = b_step_s0.scale;

  // Add the phases of each read tile, as the drain does
  dv_pe_fadd u_drain_fadd (
      .clk             (clk),
      .rst_n           (rst_n),
      .drain_fadd_valid(drain_read),
      .drain_fadd_a    (phase0),
      .drain_fadd_b    (phase1),
      .fadd_drain_valid(sum_valid),
      .fadd_drain_sum  (sum)
  );

  // Free-standing adder for direct FP32 checks
  dv_pe_fadd u_fadd (
      .clk             (clk),
      .rst_n           (rst_n),
      .drain_fadd_valid(fadd_valid),
      .drain_fadd_a    (fadd_a),
      .drain_fadd_b    (fadd_b),
      .fadd_drain_valid(fadd_sum_valid),
      .fadd_drain_sum  (fadd_sum)
  );

endmodule
