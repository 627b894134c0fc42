// Array cover point binds

bind dv_stream_walk dv_array_cover u_dv_array_cover (
    .clk(clk),
    .rst_n(rst_n),
    .flush(flush),
    .walk_state(walk_state_q)
);
