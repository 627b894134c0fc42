// Softmax reciprocal checker

module dv_smx_recip_checker
  import dv_smx_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        enable,
    input logic        recip_valid,
    input logic [31:0] recip_value
);

  logic recip_nan;

  assign recip_nan = (recip_value[30:23] == 8'hFF) && (recip_value[22:0] != '0);

  // A reciprocal of a normalizer in [2^-126, 2^126) is normal, so it is never subnormal
  a_not_subnormal :
  assert property (@(posedge clk) disable iff (!rst_n)
      recip_valid && (recip_value[30:23] == '0) |-> recip_value[22:0] == '0);

  a_never_infinite :
  assert property (@(posedge clk) disable iff (!rst_n)
      recip_valid |-> recip_value[30:0] != 31'h7F80_0000);

  a_canonical_nan :
  assert property (@(posedge clk) disable iff (!rst_n)
      recip_valid && recip_nan |-> recip_value == SMX_QNAN);

  a_hold_when_stalled :
  assert property (@(posedge clk) disable iff (!rst_n) !enable |=> $stable(recip_valid));

endmodule
