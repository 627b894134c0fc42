// Streamer lane scale reuse cover points

module dv_stream_lane_cover
  import dv_pkg::SPM_WADDR_W;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   flush,
    input logic                   scale_tile_valid,
    input logic                   scale_tile_keep,
    input logic                   scale_started,
    input logic [SPM_WADDR_W-1:0] scale_word_now,
    input logic                   scale_take,
    input logic                   scale_repeat,
    input logic                   kept_valid,
    input logic [SPM_WADDR_W-1:0] kept_word
);

  // Scale word taken from the held word
  c_scale_repeat :
  cover property (@(posedge clk) disable iff (!rst_n || flush) scale_repeat);

  // Kept word read again at a descriptor start
  c_repeat_refused :
  cover property (@(posedge clk) disable iff (!rst_n || flush)
      scale_take && scale_tile_valid && !scale_started && !scale_tile_keep && kept_valid &&
      (scale_word_now == kept_word));


endmodule
