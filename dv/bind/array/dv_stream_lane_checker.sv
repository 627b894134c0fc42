// Streamer lane checker

module dv_stream_lane_checker
  import dv_array_pkg::WORDS_W;
(
    input logic               clk,
    input logic               rst_n,
    input logic               flush,
    input logic               unpack_tile_valid,
    input logic               unpack_tile_active,
    input logic               unpack_tile_sparse,
    input logic [WORDS_W-1:0] unpack_tile_words,
    input logic [WORDS_W-1:0] unpack_tile_index_words,
    input logic               unpack_tile_done,
    input logic               data_pop,
    input logic               data_valid,
    input logic               index_pop,
    input logic               index_valid
);

  int unsigned pops_q;
  int unsigned index_pops_q;

  // Count the words popped for the row being unpacked
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pops_q       <= 0;
      index_pops_q <= 0;
    end else if (flush || unpack_tile_done) begin
      pops_q       <= 0;
      index_pops_q <= 0;
    end else begin
      if (data_pop) begin
        pops_q <= pops_q + 1;
      end
      if (index_pop) begin
        index_pops_q <= index_pops_q + 1;
      end
    end
  end

  // Pop only words that are there
  a_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n || flush) data_pop |-> data_valid);
  a_index_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n || flush) index_pop |-> index_valid);

  // A row takes exactly the words its walk reads, which keeps the two ports'
  // words in step
  a_row_words :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      unpack_tile_done && unpack_tile_active |-> (pops_q + 32'(data_pop)) == 32'(unpack_tile_words));

  // A compressed row takes every index word its walk reads, and a dense row
  // none
  a_row_index_words :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      unpack_tile_done && unpack_tile_active |->
      (index_pops_q + 32'(index_pop)) == (unpack_tile_sparse ? 32'(unpack_tile_index_words) : 0));

  // An inactive row takes no word
  a_idle_row :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      unpack_tile_valid && !unpack_tile_active |-> !data_pop && !index_pop);

endmodule
