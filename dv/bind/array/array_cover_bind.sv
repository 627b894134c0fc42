// Array cover point binds

bind dv_stream_walk dv_array_cover u_dv_array_cover (
    .clk(clk),
    .rst_n(rst_n),
    .flush(flush),
    .walk_state(walk_state_q)
);

bind dv_stream_lane dv_stream_lane_cover u_dv_stream_lane_cover (
    .clk             (clk),
    .rst_n           (rst_n),
    .flush           (flush),
    .scale_tile_valid(scale_tile_valid),
    .scale_tile_keep (scale_tile.scale_keep),
    .scale_started   (scale_started_q),
    .scale_word_now  (scale_word_now),
    .scale_take      (scale_take),
    .scale_repeat    (scale_repeat),
    .kept_valid      (kept_valid_q),
    .kept_word       (scale_word_q)
);

bind dv_array_drain dv_array_drain_cover #(
    .ROWS(ROWS)
) u_dv_array_drain_cover (
    .clk    (clk),
    .rst_n  (rst_n),
    .flush  (flush),
    .pending(pending_q)
);
