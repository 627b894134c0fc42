// Scratchpad request probe

module dv_top_spm_probe
  import dv_pkg::SPM_PORTS;
  import dv_pkg::SPM_WADDR_W;
  import dv_pkg::dv_spm_req_t;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic        [SPM_PORTS-1:0] port_spm_valid,
    input logic        [SPM_PORTS-1:0] spm_port_ready,
    input dv_spm_req_t                 port_spm_req  [SPM_PORTS]
);

  // Flatten the accepted requests for the testbench monitor
  logic [            SPM_PORTS-1:0] probe_take;
  logic [            SPM_PORTS-1:0] probe_write;
  logic [SPM_PORTS*SPM_WADDR_W-1:0] probe_addr;

  assign probe_take = port_spm_valid & spm_port_ready;

  for (genvar p = 0; p < SPM_PORTS; p++) begin : g_port
    assign probe_write[p] = port_spm_req[p].write;
    assign probe_addr[p*SPM_WADDR_W+:SPM_WADDR_W] = port_spm_req[p].addr;
  end

  // Check no request is taken in reset
  property p_quiet_in_reset;
    @(posedge clk) !rst_n |-> probe_take == '0;
  endproperty
  a_quiet_in_reset :
  assert property (p_quiet_in_reset)
  else $error("scratchpad request taken in reset: 0x%0h", probe_take);

endmodule
