// DMA walk cover points

module dv_dma_cover (
    input logic       clk,
    input logic       rst_n,
    input logic       walk_abort,
    input logic [2:0] walk_state,
    input logic       walk_emit,
    input logic       walk_last_row,
    input logic       walk_row_merge,
    input logic       walk_all_merge,
    input logic       walk_row_carry,
    input logic       walk_plane_carry
);

  logic abort_q;
  logic abort_start;
  logic [1:0] merge;
  logic row_carry;
  logic plane_carry;

  // Mark the first cycle of an abort
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_q <= 1'b0;
    end else begin
      abort_q <= walk_abort;
    end
  end

  assign abort_start = walk_abort && !abort_q;
  assign merge = {walk_all_merge, walk_row_merge};
  assign row_carry = walk_row_carry && !walk_last_row;
  assign plane_carry = walk_plane_carry && walk_last_row;

  // Abort in every walk state, numbered as the walk's state type
  covergroup cg_dma_abort_state;
    cp_state: coverpoint walk_state {
      bins idle = {3'd0};
      bins rows = {3'd1};
      bins row_sum = {3'd2};
      bins planes = {3'd3};
      bins plane_sum = {3'd4};
      bins run = {3'd5};
    }
  endgroup

  // Segments of separate rows, of merged rows and of a merged descriptor, and
  // address steps that carry into the upper half
  covergroup cg_dma_merge_carry;
    cp_merge: coverpoint merge {bins separate = {2'b00}; bins rows = {2'b01}; bins whole = {2'b11};}
    cp_row_carry: coverpoint row_carry {bins carry = {1'b1};}
    cp_plane_carry: coverpoint plane_carry {bins carry = {1'b1};}
  endgroup

  cg_dma_abort_state abort_cover = new();
  cg_dma_merge_carry merge_cover = new();

  always @(posedge clk) begin
    if (rst_n) begin
      if (abort_start) abort_cover.sample();
      if (walk_emit) merge_cover.sample();
    end
  end

endmodule
