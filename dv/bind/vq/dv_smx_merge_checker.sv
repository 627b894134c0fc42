// Softmax merge checker

module dv_smx_merge_checker
  import dv_smx_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input logic         enable,
    input logic         sum_valid,
    input dv_smx_pair_t sum
);

  logic sum_nan;

  assign sum_nan = (sum.d[30:23] == 8'hFF) && (sum.d[22:0] != '0);

  a_canonical_nan :
  assert property (@(posedge clk) disable iff (!rst_n) sum_valid && sum_nan |-> sum.d == SMX_QNAN);

  a_special_max_nan :
  assert property (@(posedge clk) disable iff (!rst_n)
      sum_valid && (sum.m.cls inside {SMX_NAN, SMX_POS_INF}) |-> sum.d == SMX_QNAN);

  a_max_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      sum_valid && (sum.m.cls == SMX_FINITE) |->
      (sum.m.value >= -M_W'(M_LIMIT)) && (sum.m.value <= M_W'(M_LIMIT)));

  a_hold_when_stalled :
  assert property (@(posedge clk) disable iff (!rst_n) !enable |=> $stable(sum_valid));

endmodule
