// Streamer lane checker

module dv_stream_lane_checker
  import dv_array_pkg::WORDS_W;
(
    input logic               clk,
    input logic               rst_n,
    input logic               flush,
    input logic               unpack_tile_valid,
    input logic               unpack_tile_active,
    input logic [WORDS_W-1:0] unpack_tile_words,
    input logic               unpack_tile_done,
    input logic               data_pop,
    input logic               data_valid
);

  int unsigned pops_q;

  // Count the words popped for the row being unpacked
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pops_q <= 0;
    end else if (flush || unpack_tile_done) begin
      pops_q <= 0;
    end else if (data_pop) begin
      pops_q <= pops_q + 1;
    end
  end

  // Pop only words that are there
  a_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n || flush) data_pop |-> data_valid);

  // A row takes exactly the words its walk reads, which keeps the two ports'
  // words in step
  a_row_words :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      unpack_tile_done && unpack_tile_active |-> (pops_q + 32'(data_pop)) == 32'(unpack_tile_words));

  // An inactive row takes no word
  a_idle_row :
  assert property (@(posedge clk) disable iff (!rst_n || flush) unpack_tile_valid && !unpack_tile_active |-> !data_pop);

endmodule
