// Rate probe of the top

// Events are sampled at the falling edge, where the next rising edge takes
// them, and stamped with a cycle count that restarts at reset exactly as the
// AXI memory model's does, so that both name a handshake by the same cycle.
module dv_perf_probe
  import dv_pkg::AXI_ADDR_W;
  import dv_pkg::AXI_ID_W;
  import dv_pkg::DMA_RD_IDS;
  import dv_pkg::DMA_WR_IDS;
  import dv_pkg::SPM_PORTS;
  import dv_pkg::SPM_PORT_DMA_RD0;
  import dv_pkg::SPM_PORT_DMA_WR0;
  import dv_pkg::SPM_PORT_DRAIN;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  array_step,
    input logic [ SPM_PORTS-1:0] port_spm_valid,
    input logic [ SPM_PORTS-1:0] spm_port_ready,
    input logic [  AXI_ID_W-1:0] arid,
    input logic [AXI_ADDR_W-1:0] araddr,
    input logic                  arvalid,
    input logic                  arready,
    input logic [  AXI_ID_W-1:0] rid,
    input logic                  rvalid,
    input logic                  rready,
    input logic [  AXI_ID_W-1:0] bid,
    input logic                  bvalid,
    input logic                  bready,
    input logic [  AXI_ID_W-1:0] awid,
    input logic                  awvalid,
    input logic                  awready,
    input logic                  wvalid,
    input logic                  s_axil_awready,
    input logic                  s_axil_wready,
    input logic                  s_axil_arready,
    input logic                  s_axil_bvalid,
    input logic                  s_axil_rvalid,
    input logic                  irq
);

  localparam int unsigned DMA_WR_PORTS = 2;
  localparam int unsigned DMA_RD_PORTS = 2;
  localparam int unsigned DRAIN_PORTS = 2;
  localparam int unsigned QUIET_EDGES = 2;

  longint unsigned cycle;
  int file;
  int unsigned edges_after_reset;
  bit reset_seen;

  // Open the event file named by +activity
  initial begin
    string path;
    file = 0;
    if ($value$plusargs("activity=%s", path)) begin
      file = $fopen(path, "w");
      if (file == 0) $fatal(1, "perf probe: cannot open %s", path);
      $fdisplay(file, "PROBE");
      $display("perf probe: events to %s", path);
    end
  end

  // Count cycles as the memory model does
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
    end
  end

  // Record handshakes, K-steps and port waits
  always @(negedge clk) begin
    if (file != 0 && rst_n === 1'b1) begin
      if (array_step === 1'b1) $fdisplay(file, "S %0d", cycle);
      if (arvalid === 1'b1 && arready === 1'b1 && arid < DMA_RD_IDS) begin
        $fdisplay(file, "A %0d %0d %0h", cycle, arid, araddr);
      end
      if (awvalid === 1'b1 && awready === 1'b1 && awid < DMA_WR_IDS) begin
        $fdisplay(file, "Q %0d", cycle);
      end
      if (bvalid === 1'b1 && bready === 1'b1 && bid < DMA_WR_IDS) begin
        $fdisplay(file, "B %0d", cycle);
      end
      if (rvalid === 1'b1 && rready !== 1'b1) begin
        $fdisplay(file, "W %0d", cycle);
      end else if (rvalid === 1'b1 && rid < DMA_RD_IDS) begin
        $fdisplay(file, "R %0d", cycle);
      end
      if ((port_spm_valid[SPM_PORT_DMA_WR0+:DMA_WR_PORTS] & ~spm_port_ready[SPM_PORT_DMA_WR0+:DMA_WR_PORTS]) != '0) begin
        $fdisplay(file, "P %0d", cycle);
      end
      for (int port = SPM_PORT_DRAIN; port < SPM_PORT_DRAIN + DRAIN_PORTS; port++) begin
        if (port_spm_valid[port] === 1'b1 && spm_port_ready[port] === 1'b1) begin
          $fdisplay(file, "D %0d", cycle);
        end
      end
      if ((port_spm_valid[SPM_PORT_DRAIN+:DRAIN_PORTS] & ~spm_port_ready[SPM_PORT_DRAIN+:DRAIN_PORTS]) != '0) begin
        $fdisplay(file, "G %0d", cycle);
      end
      if ((port_spm_valid[SPM_PORT_DMA_RD0+:DMA_RD_PORTS] & ~spm_port_ready[SPM_PORT_DMA_RD0+:DMA_RD_PORTS]) != '0) begin
        $fdisplay(file, "H %0d", cycle);
      end
    end
  end

  // Check the outputs stay quiet in reset and on the first two edges after it
  always @(posedge clk) begin
    if (rst_n === 1'b0) begin
      reset_seen <= 1'b1;
      edges_after_reset <= 0;
    end else if (edges_after_reset < QUIET_EDGES) begin
      edges_after_reset <= edges_after_reset + 1;
    end
  end

  always @(clk) begin
    if (rst_n === 1'b0 || reset_seen && edges_after_reset < QUIET_EDGES) begin
      if ({awvalid, wvalid, arvalid, s_axil_awready, s_axil_wready, s_axil_arready, s_axil_bvalid,
           s_axil_rvalid, irq} !== '0) begin
        $error(
            "perf probe: output active or unknown around reset at cycle %0d: awvalid %b wvalid %b arvalid %b awready %b wready %b arready %b bvalid %b rvalid %b irq %b",
            cycle, awvalid, wvalid, arvalid, s_axil_awready, s_axil_wready, s_axil_arready,
            s_axil_bvalid, s_axil_rvalid, irq);
      end
      if (rvalid === 1'b1 && rready === 1'b1 || bvalid === 1'b1 && bready === 1'b1) begin
        $error("perf probe: R or B handshake around reset at cycle %0d", cycle);
      end
    end
  end

  // Close the event file at the end of the run
  final begin
    if (file != 0) $fclose(file);
  end

endmodule
