// Register block AXI4-Lite checker

module dv_regs_checker
  import dv_pkg::*;
  import dv_cmd_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   s_axil_awready,
    input logic                   s_axil_wready,
    input logic                   s_axil_arready,
    input logic [            1:0] s_axil_bresp,
    input logic                   s_axil_bvalid,
    input logic                   s_axil_bready,
    input logic [ REG_DATA_W-1:0] s_axil_rdata,
    input logic [            1:0] s_axil_rresp,
    input logic                   s_axil_rvalid,
    input logic                   s_axil_rready,
    input logic                   irq,
    input logic                   wr_fire,
    input logic [ REG_ADDR_W-1:0] aw_addr_q,
    input logic                   wr_bad_value,
    input logic                   rd_fire,
    input logic [ REG_ADDR_W-1:0] rd_addr,
    input logic                   cmd_regs_stopped,
    input logic [RING_LOG2_W-1:0] ring_log2_q,
    input logic [ RING_IDX_W-1:0] head_q,
    input logic [ RING_IDX_W-1:0] ring_mask_q,
    input logic [   RING_IDX_W:0] ring_entries_q,
    input logic [ RING_IDX_W-1:0] head_masked_q
);

  localparam logic [REG_ADDR_W-1:0] REG_STATUS = 12'h00C;
  localparam logic [REG_ADDR_W-1:0] REG_RING_BASE_LO = 12'h010;
  localparam logic [REG_ADDR_W-1:0] REG_RING_BASE_HI = 12'h014;
  localparam logic [REG_ADDR_W-1:0] REG_RING_LOG2 = 12'h018;
  localparam logic [REG_ADDR_W-1:0] REG_HEAD = 12'h020;

  // Hold responses until taken
  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ));
  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ));

  // Answer only OKAY or SLVERR
  a_b_resp :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid |-> s_axil_bresp inside {AXI_RESP_OKAY, AXI_RESP_SLVERR});
  a_r_resp :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid |-> s_axil_rresp inside {AXI_RESP_OKAY, AXI_RESP_SLVERR});

  // Return STOPPED as it stood in the cycle of the AR handshake
  a_status_stopped :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_fire && (rd_addr == REG_STATUS) |=> s_axil_rdata[0] == $past(
      cmd_regs_stopped
  ));

  // Answer an RWS write by that same STOPPED value, sampled at the edge before the write
  // fires, which is its last handshake unless a B response is still waiting
  a_rws_status :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_fire && !wr_bad_value &&
      (aw_addr_q inside {REG_RING_BASE_LO, REG_RING_BASE_HI, REG_RING_LOG2, REG_HEAD}) |=>
      s_axil_bresp == ($past(
      cmd_regs_stopped, 2
  ) ? AXI_RESP_OKAY : AXI_RESP_SLVERR));

  // Keep the decoded ring size and the masked HEAD equal to RING_LOG2 and HEAD
  a_ring_decode :
  assert property (@(posedge clk) disable iff (!rst_n)
      ring_entries_q == ((RING_IDX_W + 1)'(1) << ring_log2_q) &&
      ring_mask_q == RING_IDX_W'(((RING_IDX_W + 1)'(1) << ring_log2_q) - 1'b1) &&
      head_masked_q == (head_q & ring_mask_q));

  // Accept nothing and answer nothing in reset; a random start state settles at the first edge
  a_reset_quiet :
  assert property (@(posedge clk)
      !rst_n |=> rst_n || (!s_axil_awready && !s_axil_wready && !s_axil_arready && !s_axil_bvalid &&
      !s_axil_rvalid && !irq));

endmodule
