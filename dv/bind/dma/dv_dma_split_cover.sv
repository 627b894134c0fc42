// DMA burst split cover points

module dv_dma_split_cover (
    input logic clk,
    input logic rst_n,
    input logic emit,
    input logic seg_done,
    input logic page_carry,
    input logic mid_wrap
);

  logic [1:0] carry;

  assign carry = {page_carry && mid_wrap, page_carry};

  // Bursts cut at a 4 KiB page, and the page step that carries into the upper bits
  covergroup cg_dma_split;
    cp_carry: coverpoint carry {bins page = {2'b01}; bins upper = {2'b11};}
    cp_cut: coverpoint seg_done {bins cut = {1'b0}; bins last = {1'b1};}
  endgroup

  cg_dma_split split_cover = new();

  always @(posedge clk) begin
    if (rst_n && emit) split_cover.sample();
  end

endmodule
