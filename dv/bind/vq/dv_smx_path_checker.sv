// Softmax element path checker

module dv_smx_path_checker
  import dv_smx_pkg::*;
#(
    parameter int unsigned TAG_W = 8
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          enable,
    input logic                          valid_in,
    input logic                          valid_out,
    input logic                          pass_out,
    input logic          [    TAG_W-1:0] tag_out,
    input dv_smx_pair_t                  pair_out,
    input logic          [         31:0] result_out      [SMX_LANES],
    input logic          [SMX_LANES-1:0] lane_valid_score,
    input logic          [SMX_LANES-1:0] lane_valid_pow,
    input logic                          valid_score,
    input logic                          valid_pow,
    input logic                          valid_t,
    input logic                          pass_t,
    input logic                          row_nan_t,
    input dv_smx_class_e                 row_class_t,
    input dv_smx_class_e                 chunk_class_t,
    input logic          [SMX_LANES-1:0] finite_t,
    input logic signed   [      T_W-1:0] t               [SMX_LANES],
    input logic                          valid_sum,
    input logic                          pass_sum,
    input dv_smx_class_e                 chunk_class_sum,
    input logic          [    SUM_W-1:0] sum
);

  logic [PATH_LAT-1:0] valid_ref_q;
  logic [SMX_LANES-1:0][31:0] results;

  always_comb begin
    for (int l = 0; l < SMX_LANES; l++) begin
      results[l] = result_out[l];
    end
  end

  // Count enabled cycles from each chunk in
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_ref_q <= '0;
    end else if (enable) begin
      valid_ref_q <= {valid_ref_q[PATH_LAT-2:0], valid_in};
    end
  end

  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(valid_out));

  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) valid_out == valid_ref_q[PATH_LAT-1]);

  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !enable |=> $stable(
      {valid_out, pass_out, tag_out, pair_out}
  ));

  a_pair_known :
  assert property (@(posedge clk) disable iff (!rst_n) valid_out && !pass_out |-> !$isunknown(
      {tag_out, pair_out}
  ));

  a_lanes_in_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_valid_score == {SMX_LANES{valid_score}} && lane_valid_pow == {SMX_LANES{valid_pow}});

  for (genvar l = 0; l < SMX_LANES; l++) begin : g_lane
    a_result_hold :
    assert property (@(posedge clk) disable iff (!rst_n) !enable |=> $stable(results[l]));

    a_result_known :
    assert property (@(posedge clk) disable iff (!rst_n) valid_out && pass_out |-> !$isunknown(
        {tag_out, result_out[l]}
    ));

    // The output pass relies on a row maximum at or above every finite score of the row. A
    // chunk with a NaN or +Inf has no maximum, and its powers are not used.
    a_power_not_above_one :
    assert property (@(posedge clk) disable iff (!rst_n)
        valid_t && finite_t[l] &&
        (pass_t ? (!row_nan_t && row_class_t == SMX_FINITE) : (chunk_class_t == SMX_FINITE))
        |-> t[l] <= 0);
  end

  // The largest score of a finite chunk alone adds at least 2^39
  a_sum_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_sum && !pass_sum && chunk_class_sum == SMX_FINITE |-> sum[SUM_W-1:SUM_W-6] != '0);

endmodule
