// DMA checker binds

bind dv_dma dv_dma_checker u_dv_dma_checker (
    .clk(clk),
    .rst_n(rst_n),
    .cmd_dma_cmd_valid(cmd_dma_cmd_valid),
    .dma_cmd_cmd_ready(dma_cmd_cmd_ready),
    .cmd_dma_cmd(cmd_dma_cmd),
    .dma_cmd_done_valid(dma_cmd_done_valid),
    .dma_cmd_done(dma_cmd_done),
    .cmd_dma_abort(cmd_dma_abort),
    .dma_cmd_idle(dma_cmd_idle),
    .dma_mux_ar(dma_mux_ar),
    .dma_mux_ar_valid(dma_mux_ar_valid),
    .mux_dma_ar_ready(mux_dma_ar_ready),
    .mux_dma_r(mux_dma_r),
    .mux_dma_r_valid(mux_dma_r_valid),
    .dma_mux_r_ready(dma_mux_r_ready),
    .dma_mux_aw(dma_mux_aw),
    .dma_mux_aw_valid(dma_mux_aw_valid),
    .mux_dma_aw_ready(mux_dma_aw_ready),
    .dma_mux_w(dma_mux_w),
    .dma_mux_w_valid(dma_mux_w_valid),
    .mux_dma_w_ready(mux_dma_w_ready),
    .mux_dma_b(mux_dma_b),
    .mux_dma_b_valid(mux_dma_b_valid),
    .dma_mux_b_ready(dma_mux_b_ready),
    .dma_spm_wr_req(dma_spm_wr_req),
    .dma_spm_wr_req_valid(dma_spm_wr_req_valid),
    .spm_dma_wr_req_ready(spm_dma_wr_req_ready),
    .dma_spm_rd_req(dma_spm_rd_req),
    .dma_spm_rd_req_valid(dma_spm_rd_req_valid),
    .spm_dma_rd_req_ready(spm_dma_rd_req_ready)
);

bind dv_dma_split dv_dma_split_checker u_dv_dma_split_checker (
    .clk(clk),
    .rst_n(rst_n),
    .ld_valid(split_ld_valid),
    .burst(out_burst_q),
    .place(out_place_q)
);

bind dv_dma_ld dv_dma_ld_checker u_dv_dma_ld_checker (
    .clk(clk),
    .rst_n(rst_n),
    .ar_issue(ar_issue),
    .id_busy(id_busy_q),
    .id_free(id_free),
    .r_take(r_take),
    .r_id(r_id),
    .abort(abort),
    .wr_push(wr_push),
    .wr_count(wr_count_q),
    .wr_seq(wr_seq_q),
    .wr_done_seq(wr_done_seq_q),
    .slot_pend(slot_pend_q),
    .slot_writing(ld_slot_writing),
    .beats_out(beats_out_q),
    .beats_cap(beats_cap_q),
    .ar_oldest(beats_oldest),
    .ar_beats_m1(split_burst.beats_m1),
    .cap_hold(split_ld_valid && !ar_killed && id_avail && !beats_fit),
    .wr_valid(dma_spm_wr_req_valid),
    .wr_ready(spm_dma_wr_req_ready)
);

bind dv_dma_st dv_dma_st_checker #(
    .RD_DEPTH(RD_DEPTH)
) u_dv_dma_st_checker (
    .clk(clk),
    .rst_n(rst_n),
    .aw_issue(aw_issue),
    .aw_len(aw_req.len),
    .w_push(step && beat),
    .w_last(w_beat.last),
    .wf_finish(wf_finish),
    .wf_words_left(wf_words_left_q),
    .pops(pops),
    .rvalid({spm_dma_rd_rsp[1].rvalid, spm_dma_rd_rsp[0].rvalid}),
    .data_count(data_count)
);

bind dv_axi_mux dv_axi_mux_checker u_dv_axi_mux_checker (
    .clk(clk),
    .rst_n(rst_n),
    .mux_axi_ar(mux_axi_ar),
    .mux_axi_ar_valid(mux_axi_ar_valid),
    .axi_mux_ar_ready(axi_mux_ar_ready),
    .mux_axi_aw(mux_axi_aw),
    .mux_axi_aw_valid(mux_axi_aw_valid),
    .axi_mux_aw_ready(axi_mux_aw_ready),
    .mux_axi_w(mux_axi_w),
    .mux_axi_w_valid(mux_axi_w_valid),
    .axi_mux_w_ready(axi_mux_w_ready),
    .mux_axi_r_ready(mux_axi_r_ready),
    .mux_axi_b_ready(mux_axi_b_ready),
    .w_push(w_push),
    .order_valid(order_valid),
    .mux_dma_r_valid(mux_dma_r_valid),
    .mux_cmd_r_valid(mux_cmd_r_valid),
    .mux_dma_b_valid(mux_dma_b_valid),
    .mux_cmd_b_valid(mux_cmd_b_valid),
    .mux_drain_b_valid(mux_drain_b_valid)
);
