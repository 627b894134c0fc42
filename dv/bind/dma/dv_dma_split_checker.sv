// DMA burst split checker

module dv_dma_split_checker
  import dv_pkg::*;
  import dv_dma_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             ld_valid,
    input dv_dma_burst_t    burst,
    input dv_dma_ld_place_t place
);

  logic signed      [ 6:0] skew;
  logic             [11:0] burst_end;
  dv_dma_ld_place_t        expected;

  // Place beat 0 of the burst on offer against the scratchpad words
  assign skew = 7'(burst.spm_addr[DMA_WORD_OFS_W-1:0]) - 7'(burst.mem_addr[DMA_OFS_W-1:0]);
  assign burst_end = 12'(burst.spm_addr[DMA_WORD_OFS_W-1:0]) + burst.len - 1'b1;
  assign expected.widx = DMA_WIDX_W'(skew >>> DMA_WORD_OFS_W);
  assign expected.word = burst.spm_addr[SPM_ADDR_W-1:DMA_WORD_OFS_W] +
      SPM_WADDR_W'(signed'(skew >>> DMA_WORD_OFS_W));
  assign expected.wlast = DMA_WORDS_W'(burst_end >> DMA_WORD_OFS_W);
  assign expected.first_ofs = burst.spm_addr[DMA_WORD_OFS_W-1:0];
  assign expected.last_ofs = burst_end[DMA_WORD_OFS_W-1:0];
  assign expected.rot = skew[DMA_WORD_OFS_W-1:0];

  // Keep the registered placement in step with the load burst it travels with
  a_place_matches_burst :
  assert property (@(posedge clk) disable iff (!rst_n) ld_valid |-> (place == expected));

endmodule
