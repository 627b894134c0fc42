// Netlist reset from unknown state

module dv_gate_reset_tb;
  import dv_pkg::AXI_ADDR_W;
  import dv_pkg::AXI_DATA_W;
  import dv_pkg::AXI_STRB_W;
  import dv_pkg::AXI_ID_W;
  import dv_pkg::AXI_LEN_W;
  import dv_pkg::REG_ADDR_W;
  import dv_pkg::REG_DATA_W;

  localparam realtime HALF_PERIOD = 1.25ns;
  localparam int unsigned RESET_CYCLES = 16;
  localparam int unsigned RESET_SETTLE_CYCLES = 2;
  localparam int unsigned IDLE_CYCLES = 64;
  localparam int unsigned AFTER_ACCESS_CYCLES = 8;
  localparam int unsigned CONTROL_OUTPUTS = 11;
  localparam logic [REG_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [REG_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h034;
  localparam logic [REG_ADDR_W-1:0] REG_UNMAPPED = 12'h800;
  localparam logic [REG_DATA_W-1:0] ID_VALUE = 32'h4456_0102;
  localparam logic [REG_DATA_W-1:0] IRQ_ALL = 32'hf;

  logic clk = 1'b0;
  logic rst_n = 1'bx;
  int unsigned faults = 0;
  int unsigned errors = 0;

  logic [AXI_ID_W-1:0] m_axi_awid, m_axi_arid;
  logic [AXI_ADDR_W-1:0] m_axi_awaddr, m_axi_araddr;
  logic [AXI_LEN_W-1:0] m_axi_awlen, m_axi_arlen;
  logic [2:0] m_axi_awsize, m_axi_awprot, m_axi_arsize, m_axi_arprot;
  logic [1:0] m_axi_awburst, m_axi_arburst;
  logic m_axi_awlock, m_axi_arlock;
  logic [3:0] m_axi_awcache, m_axi_arcache;
  logic m_axi_awvalid, m_axi_wlast, m_axi_wvalid, m_axi_bready, m_axi_arvalid, m_axi_rready;
  logic [AXI_DATA_W-1:0] m_axi_wdata;
  logic [AXI_STRB_W-1:0] m_axi_wstrb;
  logic s_axil_awready, s_axil_wready, s_axil_bvalid, s_axil_arready, s_axil_rvalid;
  logic [1:0] s_axil_bresp, s_axil_rresp;
  logic [REG_DATA_W-1:0] s_axil_rdata;
  logic irq;

  // Inputs, unknown at power-up
  logic m_axi_awready = 1'bx;
  logic m_axi_wready = 1'bx;
  logic [AXI_ID_W-1:0] m_axi_bid = 'x;
  logic [1:0] m_axi_bresp = 'x;
  logic m_axi_bvalid = 1'bx;
  logic m_axi_arready = 1'bx;
  logic [AXI_ID_W-1:0] m_axi_rid = 'x;
  logic [AXI_DATA_W-1:0] m_axi_rdata = 'x;
  logic [1:0] m_axi_rresp = 'x;
  logic m_axi_rlast = 1'bx;
  logic m_axi_rvalid = 1'bx;
  logic [REG_ADDR_W-1:0] s_axil_awaddr = 'x;
  logic [2:0] s_axil_awprot = 'x;
  logic s_axil_awvalid = 1'bx;
  logic [REG_DATA_W-1:0] s_axil_wdata = 'x;
  logic [REG_DATA_W/8-1:0] s_axil_wstrb = 'x;
  logic s_axil_wvalid = 1'bx;
  logic s_axil_bready = 1'bx;
  logic [REG_ADDR_W-1:0] s_axil_araddr = 'x;
  logic [2:0] s_axil_arprot = 'x;
  logic s_axil_arvalid = 1'bx;
  logic s_axil_rready = 1'bx;

  // Outputs of the design as the next rising edge sees them
  logic awready_s, wready_s, bvalid_s, arready_s, rvalid_s;
  logic [1:0] bresp_s, rresp_s;
  logic [REG_DATA_W-1:0] rdata_s;

  logic [CONTROL_OUTPUTS-1:0] control;
  assign control = {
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

  always @(negedge clk) begin
    awready_s <= s_axil_awready;
    wready_s  <= s_axil_wready;
    bvalid_s  <= s_axil_bvalid;
    bresp_s   <= s_axil_bresp;
    arready_s <= s_axil_arready;
    rvalid_s  <= s_axil_rvalid;
    rresp_s   <= s_axil_rresp;
    rdata_s   <= s_axil_rdata;
  end

  `include "dv/tests/gate/dv_gate_dut.svh"

  function automatic void fail(string text);
    errors++;
    $error("%s", text);
  endfunction

  // Count and report unknown control outputs
  function automatic void check_known(string when);
    if ($isunknown(control)) begin
      faults++;
      if (faults <= 8) begin
        $display("unknown control output %s: awvalid %b wvalid %b bready %b arvalid %b rready %b",
                 when, m_axi_awvalid, m_axi_wvalid, m_axi_bready, m_axi_arvalid, m_axi_rready);
        $display("  axil awready %b wready %b bvalid %b arready %b rvalid %b irq %b",
                 s_axil_awready, s_axil_wready, s_axil_bvalid, s_axil_arready, s_axil_rvalid, irq);
      end
    end
  endfunction

  // Register write, both channels at once
  task automatic reg_write(input logic [REG_ADDR_W-1:0] addr, input logic [REG_DATA_W-1:0] data,
                           output logic [1:0] resp);
    bit address_done = 1'b0;
    bit data_done = 1'b0;
    s_axil_awaddr  <= addr;
    s_axil_awprot  <= '0;
    s_axil_wdata   <= data;
    s_axil_wstrb   <= '1;
    s_axil_awvalid <= 1'b1;
    s_axil_wvalid  <= 1'b1;
    s_axil_bready  <= 1'b1;
    while (!(address_done && data_done)) begin
      @(posedge clk);
      if (s_axil_awvalid && awready_s === 1'b1) begin
        address_done = 1'b1;
        s_axil_awvalid <= 1'b0;
      end
      if (s_axil_wvalid && wready_s === 1'b1) begin
        data_done = 1'b1;
        s_axil_wvalid <= 1'b0;
      end
    end
    do @(posedge clk); while (bvalid_s !== 1'b1);
    resp = bresp_s;
    s_axil_bready <= 1'b0;
  endtask

  // Register read
  task automatic reg_read(input logic [REG_ADDR_W-1:0] addr, output logic [REG_DATA_W-1:0] data,
                          output logic [1:0] resp);
    s_axil_araddr  <= addr;
    s_axil_arprot  <= '0;
    s_axil_arvalid <= 1'b1;
    s_axil_rready  <= 1'b1;
    do @(posedge clk); while (arready_s !== 1'b1);
    s_axil_arvalid <= 1'b0;
    while (rvalid_s !== 1'b1) @(posedge clk);
    data = rdata_s;
    resp = rresp_s;
    s_axil_rready <= 1'b0;
  endtask

  // Clock from the first reset cycle on
  initial begin
    #5ns;
    forever #HALF_PERIOD clk = ~clk;
  end

  initial begin
    logic [REG_DATA_W-1:0] value;
    logic [1:0] resp;

    // Power up with every input but the clock unknown
    #5ns;
    $display("at power-up, control outputs %b", control);

    // Assert reset with data inputs still unknown
    rst_n = 1'b0;
    for (int cycle = 0; cycle < RESET_CYCLES; cycle++) begin
      @(negedge clk);
      if (cycle >= RESET_SETTLE_CYCLES) check_known($sformatf("in reset cycle %0d", cycle));
    end

    // Release reset with every valid input low and the rest unknown
    m_axi_bvalid   = 1'b0;
    m_axi_rvalid   = 1'b0;
    s_axil_awvalid = 1'b0;
    s_axil_wvalid  = 1'b0;
    s_axil_arvalid = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    for (int cycle = 0; cycle < IDLE_CYCLES; cycle++) begin
      @(negedge clk);
      check_known($sformatf("in cycle %0d after reset", cycle));
    end
    if (faults == 0) begin
      $display("control outputs known from reset cycle %0d on and for %0d cycles after reset",
               RESET_SETTLE_CYCLES, IDLE_CYCLES);
    end

    // Check register responses
    @(posedge clk);
    reg_read(REG_ID, value, resp);
    if (value !== ID_VALUE || resp !== dv_pkg::AXI_RESP_OKAY) begin
      fail($sformatf("ID reads 0x%h with response %b", value, resp));
    end
    reg_read(REG_UNMAPPED, value, resp);
    if (resp !== dv_pkg::AXI_RESP_SLVERR)
      fail($sformatf("read of an unmapped offset answered %b", resp));
    reg_write(REG_IRQ_ENABLE, IRQ_ALL, resp);
    if (resp !== dv_pkg::AXI_RESP_OKAY) fail($sformatf("write of IRQ_ENABLE answered %b", resp));
    reg_read(REG_IRQ_ENABLE, value, resp);
    if (value !== IRQ_ALL || resp !== dv_pkg::AXI_RESP_OKAY) begin
      fail($sformatf(
           "IRQ_ENABLE reads 0x%h with response %b after a write of 0x%h", value, resp, IRQ_ALL));
    end
    for (int cycle = 0; cycle < AFTER_ACCESS_CYCLES; cycle++) begin
      @(negedge clk);
      check_known("after register accesses");
    end
    $display("register reads and writes answered");

    if (faults != 0) fail($sformatf("control outputs unknown at %0d checked edges", faults));
    if (errors == 0) $display("PASS: control outputs known after reset from unknown state");
    $finish;
  end

endmodule
