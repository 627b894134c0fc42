// Scratchpad bank arbiter cover points

module dv_spm_cover #(
    parameter  int unsigned OPERAND_PORTS = 40,
    parameter  int unsigned ENGINE_PORTS  = 10,
    parameter  int unsigned DMA_PORTS     = 4,
    localparam int unsigned PORTS         = OPERAND_PORTS + ENGINE_PORTS + DMA_PORTS
) (
    input logic             clk,
    input logic             rst_n,
    input logic [PORTS-1:0] grant,
    input logic [PORTS-1:0] urgent,
    input logic [PORTS-1:0] partial
);

  // Build the class masks at the port width, which can exceed 32 bits
  localparam logic [PORTS-1:0] OPERAND_MASK = ~({PORTS{1'b1}} << OPERAND_PORTS);
  localparam logic [PORTS-1:0] DMA_MASK = {PORTS{1'b1}} << (OPERAND_PORTS + ENGINE_PORTS);
  localparam logic [PORTS-1:0] ENGINE_MASK = ~(OPERAND_MASK | DMA_MASK);

  logic [1:0] aged;
  logic [2:0] rmw;

  // Classes of the aged and of the read-modify-write grants
  assign aged = {|(grant & urgent & DMA_MASK), |(grant & urgent & ENGINE_MASK)};
  assign rmw = {
    |(grant & partial & DMA_MASK),
    |(grant & partial & ENGINE_MASK),
    |(grant & partial & OPERAND_MASK)
  };

  covergroup cg_spm_grant;
    cp_aged: coverpoint aged {bins engine = {2'b01}; bins dma = {2'b10};}
    cp_rmw: coverpoint rmw {bins engine = {3'b010}; bins dma = {3'b100};}
  endgroup

  cg_spm_grant grant_cover = new();

  always @(posedge clk) begin
    if (rst_n && (grant != '0)) grant_cover.sample();
  end

endmodule
