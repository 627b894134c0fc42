// Scratchpad bank

module dv_spm_bank
  import dv_pkg::SPM_PORTS;
  import dv_pkg::SPM_PORT_A0;
  import dv_pkg::SPM_PORT_RELOAD;
  import dv_pkg::SPM_PORT_DMA_RD0;
  import dv_pkg::SPM_WORD_W;
  import dv_pkg::SPM_WORD_BYTES;
  import dv_pkg::dv_spm_req_t;
#(
    parameter int unsigned BANKS = 32,
    parameter int unsigned BANK_WORDS = 1024,
    localparam int unsigned PORTS = SPM_PORTS,
    localparam int unsigned OPERAND_PORTS = SPM_PORT_RELOAD - SPM_PORT_A0
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic        [        PORTS-1:0] port_bank_req,
    input  logic        [        PORTS-1:0] port_bank_urgent,
    input  logic        [        PORTS-1:0] port_bank_partial,
    input  dv_spm_req_t                     port_bank_entry        [PORTS],
    output logic        [        PORTS-1:0] bank_port_grant,
    output logic        [OPERAND_PORTS-1:0] bank_port_operand_grant,
    output logic                            bank_port_operand_open,
    output logic        [   SPM_WORD_W-1:0] bank_port_rdata
);

  localparam int unsigned BANK_W = $clog2(BANKS);
  localparam int unsigned ROW_W = $clog2(BANK_WORDS);
  localparam int unsigned MACRO_WORDS = 256;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_WORDS);
  localparam int unsigned MACROS = BANK_WORDS / MACRO_WORDS;
  localparam int unsigned MACRO_W = (MACROS > 1) ? $clog2(MACROS) : 1;

  logic                             arb_valid;
  logic                             xbar_valid_q;
  logic        [         PORTS-1:0] xbar_grant_q;
  dv_spm_req_t                      xbar_entry;
  logic        [         ROW_W-1:0] xbar_row;
  logic                             xbar_partial;
  logic        [        MACROS-1:0] ram_ce_q;
  logic                             ram_we_q;
  logic        [  MACRO_ADDR_W-1:0] ram_addr_q;
  logic        [    SPM_WORD_W-1:0] ram_wdata_q;
  logic        [    SPM_WORD_W-1:0] ram_rdata    [MACROS];
  logic        [SPM_WORD_BYTES-1:0] ram_mask_q;
  logic                             ram_read_q;
  logic                             ram_rmw_q;
  logic                             out_read_q;
  logic                             out_rmw_q;
  logic        [    SPM_WORD_W-1:0] out_word;
  logic        [    SPM_WORD_W-1:0] out_merged;
  logic        [        MACROS-1:0] ram_ce_next;

  // Arbitrate among the ports aimed at this bank
  dv_spm_arb #(
      .OPERAND_PORTS(OPERAND_PORTS),
      .ENGINE_PORTS (SPM_PORT_DMA_RD0 - SPM_PORT_RELOAD),
      .DMA_PORTS    (SPM_PORTS - SPM_PORT_DMA_RD0)
  ) u_arb (
      .clk              (clk),
      .rst_n            (rst_n),
      .port_arb_req     (port_bank_req),
      .port_arb_urgent  (port_bank_urgent),
      .port_arb_partial (port_bank_partial),
      .arb_port_grant   (bank_port_grant),
      .arb_operand_grant(bank_port_operand_grant),
      .arb_operand_open (bank_port_operand_open),
      .arb_bank_valid   (arb_valid)
  );

  // Register the grant
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xbar_valid_q <= 1'b0;
    end else begin
      xbar_valid_q <= arb_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (arb_valid) begin
      xbar_grant_q <= bank_port_grant;
    end
  end

  // Pull the granted request across the crossbar
  always_comb begin
    xbar_entry = '0;
    for (int p = 0; p < PORTS; p++) begin
      xbar_entry = xbar_entry | (port_bank_entry[p] & {$bits(dv_spm_req_t) {xbar_grant_q[p]}});
    end
  end

  assign xbar_row = xbar_entry.addr[BANK_W+:ROW_W];
  assign xbar_partial = xbar_entry.write && (xbar_entry.mask != '1);

  // Select the macro for a new access or the write half of a merge
  if (MACROS > 1) begin : g_macro_select
    logic [MACRO_W-1:0] xbar_macro;
    logic [MACRO_W-1:0] ram_macro_q;
    logic [MACRO_W-1:0] out_macro_q;

    assign xbar_macro = xbar_row[ROW_W-1-:MACRO_W];

    always_comb begin
      ram_ce_next = '0;
      if (xbar_valid_q) begin
        ram_ce_next[xbar_macro] = 1'b1;
      end else if (out_rmw_q) begin
        ram_ce_next[out_macro_q] = 1'b1;
      end
    end

    // Carry the macro index to its output
    always_ff @(posedge clk) begin
      if (xbar_valid_q) begin
        ram_macro_q <= xbar_macro;
      end
      if (ram_read_q || ram_rmw_q) begin
        out_macro_q <= ram_macro_q;
      end
    end

    assign out_word = ram_rdata[out_macro_q];
  end else begin : g_macro_single
    assign ram_ce_next[0] = xbar_valid_q || out_rmw_q;
    assign out_word = ram_rdata[0];
  end

  // Drive the macro enables from flops that reset at a clock edge. An
  // asynchronous clear would move them inside the macro's setup and hold
  // window when reset meets an access, so the macro might write part of a
  // word. The access registered before reset is carried out at that edge.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ram_ce_q <= '0;
      ram_we_q <= 1'b0;
    end else begin
      ram_ce_q <= ram_ce_next;
      ram_we_q <= xbar_valid_q ? (xbar_entry.write && !xbar_partial) : out_rmw_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_read_q <= 1'b0;
      ram_rmw_q  <= 1'b0;
    end else begin
      ram_read_q <= xbar_valid_q && !xbar_entry.write;
      ram_rmw_q  <= xbar_valid_q && xbar_partial;
    end
  end

  // Hold the row and the new bytes until the merge has written them
  always_ff @(posedge clk) begin
    if (xbar_valid_q) begin
      ram_addr_q  <= xbar_row[MACRO_ADDR_W-1:0];
      ram_mask_q  <= xbar_entry.mask;
      ram_wdata_q <= xbar_entry.data;
    end else if (out_rmw_q) begin
      ram_wdata_q <= out_merged;
    end
  end

  for (genvar m = 0; m < MACROS; m++) begin : g_ram
    dv_ram_sp #(
        .WORDS(MACRO_WORDS),
        .WIDTH(SPM_WORD_W)
    ) u_ram (
        .clk      (clk),
        .ram_ce   (ram_ce_q[m]),
        .ram_we   (ram_we_q),
        .ram_addr (ram_addr_q),
        .ram_wdata(ram_wdata_q),
        .ram_rdata(ram_rdata[m])
    );
  end

  // Track what the macros return next cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_read_q <= 1'b0;
      out_rmw_q  <= 1'b0;
    end else begin
      out_read_q <= ram_read_q;
      out_rmw_q  <= ram_rmw_q;
    end
  end

  // Merge the new bytes into the word just read
  always_comb begin
    for (int i = 0; i < SPM_WORD_BYTES; i++) begin
      out_merged[8*i+:8] = ram_mask_q[i] ? ram_wdata_q[8*i+:8] : out_word[8*i+:8];
    end
  end

  // Register read data for the return crossbar
  always_ff @(posedge clk) begin
    if (out_read_q) begin
      bank_port_rdata <= out_word;
    end
  end

endmodule
