// Softmax row statistics checker

module dv_smx_rowend_checker
  import dv_smx_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        enable,
    input logic        stats_valid,
    input dv_smx_row_t stats
);

  logic recip_nan;
  logic alpha_nan;

  assign recip_nan = (stats.recip[30:23] == 8'hFF) && (stats.recip[22:0] != '0);
  assign alpha_nan = (stats.alpha[30:23] == 8'hFF) && (stats.alpha[22:0] != '0);

  a_alpha_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      stats_valid |-> (stats.alpha == SMX_QNAN) || (stats.alpha <= 32'h3F80_0000));

  a_alpha_nan_with_max :
  assert property (@(posedge clk) disable iff (!rst_n)
      stats_valid |-> alpha_nan == (stats.m.cls inside {SMX_NAN, SMX_POS_INF}));

  a_invalid_with_nan :
  assert property (@(posedge clk) disable iff (!rst_n)
      stats_valid && !stats.invalid |-> !recip_nan && !alpha_nan);

  a_hold_when_stalled :
  assert property (@(posedge clk) disable iff (!rst_n) !enable |=> $stable(stats_valid));

endmodule
