// VQ cover point binds

bind dv_vq_seq dv_vq_cover u_dv_vq_cover (
    .clk(clk),
    .rst_n(rst_n),
    .seq_abort(abort),
    .seq_state(seq_state_q)
);
