// Scratchpad port queue checker

module dv_spm_port_checker
  import dv_pkg::SPM_WADDR_W;
  import dv_pkg::dv_spm_req_t;
  import dv_pkg::spm_bank_of;
#(
    parameter int unsigned BANK_W = 5
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          port_spm_valid,
    input logic                          spm_port_ready,
    input dv_spm_req_t                   port_spm_req,
    input logic                          port_bank_valid,
    input logic        [     BANK_W-1:0] port_bank_index,
    input logic        [SPM_WADDR_W-1:0] port_bank_addr,
    input logic                          port_bank_write,
    input logic                          port_bank_partial,
    input logic                          bank_port_grant,
    input logic        [            1:0] queue_count_q
);

  // Refuse requests while in reset
  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !spm_port_ready);

  // Keep the queue within its two entries
  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) queue_count_q <= 2'd2);

  a_ready_when_room :
  assert property (@(posedge clk) disable iff (!rst_n) spm_port_ready |-> queue_count_q != 2'd2);

  // Hold a request until it is accepted
  a_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      port_spm_valid && !spm_port_ready |=> port_spm_valid && $stable(
      port_spm_req
  ));

  // Grant only a present head, and hold the head until granted
  a_grant_to_head :
  assert property (@(posedge clk) disable iff (!rst_n) bank_port_grant |-> port_bank_valid);

  a_head_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      port_bank_valid && !bank_port_grant |=> port_bank_valid && $stable(
      port_bank_index
  ) && $stable(
      port_bank_write
  ) && $stable(
      port_bank_partial
  ));

  // Keep the head's bank that of its word, which the joined reads rely on
  a_head_bank_of_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      port_bank_valid |-> port_bank_index == BANK_W'(spm_bank_of(
      port_bank_addr, BANK_W
  )));

  a_known_controls :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {spm_port_ready, port_bank_valid, bank_port_grant}
  ));

endmodule
