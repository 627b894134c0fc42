// SRAM macro model for netlist simulation

// The platform's own model ORs each write into the old word, so netlist
// tests read this one instead. It behaves as the RTL model in dv_ram_sp:
// read data is valid only in the cycle after a read. Without +sram_x the
// words start from random values, as a powered-up SRAM does.
module fakeram7_256x256 (
    output logic [255:0] rd_out,
    input  logic [  7:0] addr_in,
    input  logic         we_in,
    input  logic [255:0] wd_in,
    input  logic         clk,
    input  logic         ce_in
);

  localparam int unsigned WORDS = 256;
  localparam int unsigned WIDTH = 256;

  logic [WIDTH-1:0] ram_mem[WORDS];

  // Fill the words at start
  initial begin
    if (!$test$plusargs("sram_x")) begin
      for (int word = 0; word < WORDS; word++) begin
        for (int part = 0; part < WIDTH / 32; part++) begin
          ram_mem[word][32*part+:32] = $urandom;
        end
      end
    end
  end

  // Read and write; a write to an unknown place spoils every word
  always @(posedge clk) begin
    if (ce_in === 1'b0) begin
      rd_out <= 'x;
    end else if (we_in === 1'b0) begin
      rd_out <= (ce_in === 1'b1 && !$isunknown(addr_in)) ? ram_mem[addr_in] : 'x;
    end else if (we_in === 1'b1 && ce_in === 1'b1 && !$isunknown(addr_in)) begin
      ram_mem[addr_in] <= wd_in;
      rd_out <= 'x;
    end else begin
      for (int word = 0; word < WORDS; word++) begin
        ram_mem[word] <= 'x;
      end
      rd_out <= 'x;
    end
  end

endmodule
