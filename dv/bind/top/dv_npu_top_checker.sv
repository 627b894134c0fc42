// Top-level port checker

module dv_npu_top_checker (
    input logic clk,
    input logic rst_sync_n,
    input logic m_axi_awvalid,
    input logic m_axi_wvalid,
    input logic m_axi_bready,
    input logic m_axi_arvalid,
    input logic m_axi_rready,
    input logic s_axil_awready,
    input logic s_axil_wready,
    input logic s_axil_bvalid,
    input logic s_axil_arready,
    input logic s_axil_rvalid,
    input logic irq
);

  logic [10:0] port_active;

  assign port_active = {
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_bready,
    m_axi_arvalid,
    m_axi_rready,
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rvalid,
    irq
  };

  // Check both clock edges, so that a reset asserted between them is seen
  a_quiet_in_reset_rise :
  assert property (@(posedge clk) !rst_sync_n |-> port_active == '0)
  else
    $error(
        "handshake or irq high in reset: m_axi aw w b ar r, s_axil aw w b ar r, irq = %b",
        port_active
    );

  a_quiet_in_reset_fall :
  assert property (@(negedge clk) !rst_sync_n |-> port_active == '0)
  else
    $error(
        "handshake or irq high in reset: m_axi aw w b ar r, s_axil aw w b ar r, irq = %b",
        port_active
    );

endmodule
