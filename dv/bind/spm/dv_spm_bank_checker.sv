// Scratchpad bank checker

module dv_spm_bank_checker #(
    parameter int unsigned MACROS = 4,
    parameter int unsigned ADDR_W = 8
) (
    input logic              clk,
    input logic              rst_n,
    input logic [MACROS-1:0] ram_ce_q,
    input logic              ram_we_q,
    input logic [ADDR_W-1:0] ram_addr_q,
    input logic              ram_read_q,
    input logic              ram_rmw_q
);

  // Access one macro a cycle
  a_one_macro :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(ram_ce_q));

  // Clear the enables at the first edge in reset
  a_reset_clears :
  assert property (@(posedge clk) !rst_n |=> ram_ce_q == '0 && !ram_we_q);

  a_known_controls :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({ram_ce_q, ram_we_q}));

  // Read, idle, then write the merged word at the same row of the same macro
  a_merge_sequence :
  assert property (@(posedge clk) disable iff (!rst_n)
      ram_rmw_q |-> ram_ce_q != '0 && !ram_we_q
      ##1 ram_ce_q == '0
      ##1 ram_ce_q == $past(
      ram_ce_q, 2
  ) && ram_we_q && ram_addr_q == $past(
      ram_addr_q, 2
  ));

  a_read_enables :
  assert property (@(posedge clk) disable iff (!rst_n) ram_read_q |-> ram_ce_q != '0 && !ram_we_q);

endmodule
