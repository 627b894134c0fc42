// Netlist job testbench

// Register accesses sample the design at the falling edge and drive after the
// rising edge, as the memory model does, so no race with the zero-delay
// netlist can move a handshake.
module dv_gate_job_tb;
  import dv_pkg::AXI_ADDR_W;
  import dv_pkg::AXI_DATA_W;
  import dv_pkg::AXI_STRB_W;
  import dv_pkg::AXI_ID_W;
  import dv_pkg::AXI_LEN_W;
  import dv_pkg::REG_ADDR_W;
  import dv_pkg::REG_DATA_W;

  localparam realtime HALF_PERIOD = 1.25ns;
  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned POLL_CYCLES = 64;
  localparam int unsigned PROGRESS_CYCLES = 2000;
  localparam logic [REG_ADDR_W-1:0] REG_STATUS = 12'h00c;
  localparam logic [REG_ADDR_W-1:0] REG_HEAD = 12'h020;
  localparam logic [REG_ADDR_W-1:0] REG_IRQ_STATUS = 12'h030;
  localparam logic [REG_DATA_W-1:0] STATUS_JOB_ACTIVE = 32'h4;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  longint unsigned cycle = 0;

  logic [AXI_ID_W-1:0] m_axi_awid, m_axi_bid, m_axi_arid, m_axi_rid;
  logic [AXI_ADDR_W-1:0] m_axi_awaddr, m_axi_araddr;
  logic [AXI_LEN_W-1:0] m_axi_awlen, m_axi_arlen;
  logic [2:0] m_axi_awsize, m_axi_awprot, m_axi_arsize, m_axi_arprot;
  logic [1:0] m_axi_awburst, m_axi_arburst, m_axi_bresp, m_axi_rresp;
  logic m_axi_awlock, m_axi_arlock;
  logic [3:0] m_axi_awcache, m_axi_arcache;
  logic m_axi_awvalid, m_axi_awready, m_axi_wlast, m_axi_wvalid, m_axi_wready;
  logic m_axi_bvalid, m_axi_bready, m_axi_arvalid, m_axi_arready;
  logic m_axi_rlast, m_axi_rvalid, m_axi_rready;
  logic [AXI_DATA_W-1:0] m_axi_wdata, m_axi_rdata;
  logic [AXI_STRB_W-1:0] m_axi_wstrb;

  logic [REG_ADDR_W-1:0] s_axil_awaddr = '0;
  logic [REG_ADDR_W-1:0] s_axil_araddr = '0;
  logic [2:0] s_axil_awprot = '0;
  logic [2:0] s_axil_arprot = '0;
  logic s_axil_awvalid = 1'b0;
  logic s_axil_wvalid = 1'b0;
  logic s_axil_bready = 1'b0;
  logic s_axil_arvalid = 1'b0;
  logic s_axil_rready = 1'b0;
  logic [REG_DATA_W-1:0] s_axil_wdata = '0;
  logic [REG_DATA_W/8-1:0] s_axil_wstrb = '0;
  logic s_axil_awready, s_axil_wready, s_axil_bvalid, s_axil_arready, s_axil_rvalid;
  logic [1:0] s_axil_bresp, s_axil_rresp;
  logic [REG_DATA_W-1:0] s_axil_rdata;
  logic irq;

  // Outputs of the design as the next rising edge sees them
  logic awready_s, wready_s, bvalid_s, arready_s, rvalid_s, irq_s;
  logic [1:0] bresp_s, rresp_s;
  logic [REG_DATA_W-1:0] rdata_s;

  always #HALF_PERIOD clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle % PROGRESS_CYCLES == 0) begin
      $display("cycle %0d", cycle);
    end
  end

  always @(negedge clk) begin
    awready_s <= s_axil_awready;
    wready_s <= s_axil_wready;
    bvalid_s <= s_axil_bvalid;
    bresp_s <= s_axil_bresp;
    arready_s <= s_axil_arready;
    rvalid_s <= s_axil_rvalid;
    rresp_s <= s_axil_rresp;
    rdata_s <= s_axil_rdata;
    irq_s <= irq;
  end

  `include "dv/tests/gate/dv_gate_dut.svh"

  // System memory
  dv_gate_axi_mem u_mem (
      .clk    (clk),
      .rst_n  (rst_n),
      .awid   (m_axi_awid),
      .awaddr (m_axi_awaddr),
      .awlen  (m_axi_awlen),
      .awsize (m_axi_awsize),
      .awburst(m_axi_awburst),
      .awlock (m_axi_awlock),
      .awcache(m_axi_awcache),
      .awprot (m_axi_awprot),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .wdata  (m_axi_wdata),
      .wstrb  (m_axi_wstrb),
      .wlast  (m_axi_wlast),
      .wvalid (m_axi_wvalid),
      .wready (m_axi_wready),
      .bid    (m_axi_bid),
      .bresp  (m_axi_bresp),
      .bvalid (m_axi_bvalid),
      .bready (m_axi_bready),
      .arid   (m_axi_arid),
      .araddr (m_axi_araddr),
      .arlen  (m_axi_arlen),
      .arsize (m_axi_arsize),
      .arburst(m_axi_arburst),
      .arlock (m_axi_arlock),
      .arcache(m_axi_arcache),
      .arprot (m_axi_arprot),
      .arvalid(m_axi_arvalid),
      .arready(m_axi_arready),
      .rid    (m_axi_rid),
      .rdata  (m_axi_rdata),
      .rresp  (m_axi_rresp),
      .rlast  (m_axi_rlast),
      .rvalid (m_axi_rvalid),
      .rready (m_axi_rready)
  );

  // Register write, both channels at once
  task automatic reg_write(input logic [REG_ADDR_W-1:0] addr, input logic [REG_DATA_W-1:0] data);
    bit address_done = 1'b0;
    bit data_done = 1'b0;
    s_axil_awaddr  <= addr;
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
    s_axil_bready <= 1'b0;
    if (bresp_s !== dv_pkg::AXI_RESP_OKAY) begin
      $error("write of 0x%h at 0x%h answered %b", data, addr, bresp_s);
    end
  endtask

  // Register read
  task automatic reg_read(input logic [REG_ADDR_W-1:0] addr, output logic [REG_DATA_W-1:0] data);
    s_axil_araddr  <= addr;
    s_axil_arvalid <= 1'b1;
    s_axil_rready  <= 1'b1;
    do @(posedge clk); while (arready_s !== 1'b1);
    s_axil_arvalid <= 1'b0;
    while (rvalid_s !== 1'b1) @(posedge clk);
    data = rdata_s;
    s_axil_rready <= 1'b0;
    if (rresp_s !== dv_pkg::AXI_RESP_OKAY || $isunknown(data)) begin
      $error("read at 0x%h answered %b with 0x%h", addr, rresp_s, data);
    end
  endtask

  logic [REG_DATA_W-1:0] irq_seen;
  int marks_file;

  // Serve interrupts and poll until HEAD reaches the end of a job
  task automatic wait_done(input longint unsigned expected_head, input longint unsigned max_cycles);
    logic [REG_DATA_W-1:0] value, status, head;
    longint unsigned start;
    start = cycle;
    forever begin
      for (int wait_cycle = 0; wait_cycle < POLL_CYCLES && irq_s !== 1'b1; wait_cycle++) begin
        @(posedge clk);
      end
      if (irq_s === 1'b1) begin
        reg_read(REG_IRQ_STATUS, value);
        irq_seen |= value;
        if (value != 0) reg_write(REG_IRQ_STATUS, value);
      end
      reg_read(REG_STATUS, status);
      reg_read(REG_HEAD, head);
      if (head == expected_head && !(status & STATUS_JOB_ACTIVE)) break;
      if (cycle - start > max_cycles) begin
        $error("watchdog: no completion after %0d cycles (HEAD %0d, STATUS 0x%h)", max_cycles,
               head, status);
        break;
      end
    end

    // Note the memory model's cycle of each completion with +marks
    if (marks_file != 0) $fdisplay(marks_file, "J %0d %0d", expected_head, u_mem.cycle);
  endtask

  // Run the job and dump the result
  initial begin
    string mem_path, regs_path, dump_path;
    int regs_file, dump_file;
    string kind, command, marks_path, miss_path, miss_line;
    int miss_file;
    logic [REG_ADDR_W-1:0] addr;
    logic [REG_DATA_W-1:0] value;
    logic [REG_ADDR_W-1:0] read_back[$];
    longint unsigned expected_head, max_cycles, start;
    int unsigned early_reset;

    if (!$value$plusargs(
            "mem=%s", mem_path
        ) || !$value$plusargs(
            "regs=%s", regs_path
        ) || !$value$plusargs(
            "dump=%s", dump_path
        )) begin
      $fatal(1, "+mem, +regs and +dump are required");
    end
    // Hold reset from the start with +early_reset=1, so that no checker bound
    // into the RTL sees a clock edge before the first reset
    if ($value$plusargs("early_reset=%d", early_reset) && early_reset != 0) rst_n = 1'b0;

    // Build the stimulus files first with +prepare, and note completions with +marks
    if ($value$plusargs("prepare=%s", command)) begin
      $display("stimulus: %s", command);
      if ($system(command) != 0) $fatal(1, "stimulus command failed: %s", command);
    end
    marks_file = 0;
    if ($value$plusargs("marks=%s", marks_path)) begin
      marks_file = $fopen(marks_path, "w");
      if (marks_file == 0) $fatal(1, "cannot open %s", marks_path);
    end
    irq_seen = '0;
    u_mem.load(mem_path);

    // Reset with every input idle
    repeat (2) @(negedge clk);
    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
    $display("out of reset at cycle %0d", cycle);

    // Program the registers
    regs_file = $fopen(regs_path, "r");
    if (regs_file == 0) $fatal(1, "cannot open %s", regs_path);
    while ($fscanf(
        regs_file, "%s", kind
    ) == 1) begin
      if (kind == "W") begin
        void'($fscanf(regs_file, "%h %h\n", addr, value));
        reg_write(addr, value);
      end else if (kind == "R") begin
        void'($fscanf(regs_file, "%h\n", addr));
        read_back.push_back(addr);
      end else if (kind == "E") begin
        void'($fscanf(regs_file, "%h %h\n", expected_head, max_cycles));
      end else if (kind == "D") begin
        void'($fscanf(regs_file, "%h %h\n", expected_head, max_cycles));
        wait_done(expected_head, max_cycles);
        $display("HEAD %0d reached at cycle %0d", expected_head, cycle);
      end else begin
        $fatal(1, "unknown line kind %s in %s", kind, regs_path);
      end
    end
    $fclose(regs_file);
    $display("ring started at cycle %0d, waiting for HEAD %0d", cycle, expected_head);

    // Wait for the last job
    start = cycle;
    wait_done(expected_head, max_cycles);
    $display("job done at cycle %0d, %0d cycles after the ring started", cycle, cycle - start);

    // Dump registers, interrupts and memory
    dump_file = $fopen(dump_path, "w");
    foreach (read_back[index]) begin
      reg_read(read_back[index], value);
      $fdisplay(dump_file, "R %03h %08h", read_back[index], value);
    end
    $fdisplay(dump_file, "I %08h", irq_seen);
    $fdisplay(dump_file, "C %0d", cycle - start);
    u_mem.dump(dump_file);
    $fdisplay(dump_file, "END");
    $fclose(dump_file);
    $display("dump written to %s", dump_path);

    if (marks_file != 0) $fclose(marks_file);

    // Check the dump with +check
    if ($value$plusargs("check=%s", command)) begin
      $fflush();
      $display("check: %s", command);
      if ($system(command) != 0) $error("check failed: %s", command);
    end

    // Report a rate that the check found short, apart from a data failure
    if ($value$plusargs("rate_miss=%s", miss_path)) begin
      miss_file = $fopen(miss_path, "r");
      if (miss_file != 0) begin
        if ($fgets(miss_line, miss_file) == 0) miss_line = "(no text)";
        $fclose(miss_file);
        if (miss_line.len() > 0 && miss_line[miss_line.len()-1] == "\n") begin
          miss_line = miss_line.substr(0, miss_line.len() - 2);
        end
        $error("RATE MISS: %s", miss_line);
      end
    end
    $finish;
  end

endmodule
