// VQ engine checkers

bind dv_vq dv_vq_checker u_dv_vq_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .cmd_valid        (cmd_vq_cmd_valid),
    .cmd_ready        (vq_cmd_cmd_ready),
    .done_valid       (vq_cmd_done_valid),
    .abort            (cmd_vq_abort),
    .idle             (vq_cmd_idle),
    .rd_valid         (vq_spm_rd_valid),
    .rd_ready         (spm_vq_rd_ready),
    .rd_req           (vq_spm_rd_req),
    .rd_rsp           (spm_vq_rd_rsp),
    .ret_in_ready     (ret_in_ready),
    .rd_room          (rd_room),
    .wr_valid         (vq_spm_wr_valid),
    .wr_ready         (spm_vq_wr_ready),
    .wr_req           (vq_spm_wr_req),
    .wr_rsp           (spm_vq_wr_rsp),
    .wr_pending       (u_wr.wr_pending_q),
    .wr_room          (wr_room),
    .dp_out           (dp_out),
    .quant_out        (quant_out),
    .vec_out          (vec_out),
    .quant_empty      (quant_empty),
    .vec_empty        (vec_empty),
    .quant_block_load (u_quant.block_load),
    .quant_block_valid(u_quant.valid_s4),
    .quant_block_phase(u_quant.phase_s4),
    .pack_pend_emit   (u_quant.u_pack.advance && u_quant.u_pack.pend_valid_q),
    .pack_fill_emit   (u_quant.u_pack.fill_write),
    .col_fill         (col_fill),
    .col_fill_ready   (col_fill_ready),
    .col_valid        (col_valid_s0),
    .col_empty        (col_empty),
    .quant_row_valid  (vq_pop && (head.kind == GROUP_QUANT))
);

bind dv_quant_col dv_quant_col_checker u_dv_quant_col_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .flush         (flush),
    .fill_valid    (fill_valid),
    .fill_ready    (fill_ready),
    .fill_qtag     (fill_qtag),
    .fill_ctag     (fill_ctag),
    .fill_tile_qtag(tile_qtag_q[fill_buf_q]),
    .fill_tile_ctag(tile_ctag_q[fill_buf_q]),
    .tile_full     (tile_full_q),
    .drain_valid   (tile_full_q[drain_buf_q]),
    .col_valid_s0  (col_valid_s0),
    .col_tag_s0    (col_tag_s0)
);

// A row's p0 sits at stage 23 of the vector unit: the GELU starts at stage 18
bind dv_vec dv_vec_gelu_checker u_dv_vec_gelu_checker (
    .clk(clk),
    .rst_n(rst_n),
    .row_valid(valid_q[23]),
    .row_gelu(tag_q[23].ops.gelu),
    .row_lanes(lanes_q[23]),
    .p0(
    '{
        g_lane[0].u_lane.u_act.p0_g5,
        g_lane[1].u_lane.u_act.p0_g5,
        g_lane[2].u_lane.u_act.p0_g5,
        g_lane[3].u_lane.u_act.p0_g5,
        g_lane[4].u_lane.u_act.p0_g5,
        g_lane[5].u_lane.u_act.p0_g5,
        g_lane[6].u_lane.u_act.p0_g5,
        g_lane[7].u_lane.u_act.p0_g5,
        g_lane[8].u_lane.u_act.p0_g5,
        g_lane[9].u_lane.u_act.p0_g5,
        g_lane[10].u_lane.u_act.p0_g5,
        g_lane[11].u_lane.u_act.p0_g5,
        g_lane[12].u_lane.u_act.p0_g5,
        g_lane[13].u_lane.u_act.p0_g5,
        g_lane[14].u_lane.u_act.p0_g5,
        g_lane[15].u_lane.u_act.p0_g5
    }
    )
);

bind dv_vq_wr dv_vq_wr_checker u_dv_vq_wr_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .abort         (abort),
    .wr_pending    (wr_pending_q),
    .head_committed(head_committed),
    .retire        (retire),
    .slot_head     (slot_head_q),
    .port_valid    (port_valid_q),
    .port_ready    (spm_vq_wr_ready),
    .port_seq      ('{port_req_q[0].seq, port_req_q[1].seq}),
    .wdone         ('{spm_vq_wr_rsp[0].wdone, spm_vq_wr_rsp[1].wdone}),
    .queue_valid   (fifo_out_valid),
    .queue_seq     ('{fifo_out[0].seq, fifo_out[1].seq}),
    .push          (fifo_push & fifo_in_ready),
    .push_seq      ('{fifo_in[0].seq, fifo_in[1].seq})
);

bind dv_smx dv_smx_checker u_dv_smx_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .abort         (abort),
    .live          (live),
    .busy          (busy_q),
    .accept        (accept),
    .head_pop      (head_pop),
    .tag_valid     (tag_valid),
    .tag_push      (group_valid && group_ready),
    .tag_in_ready  (tag_in_ready),
    .head_tag      (head_tag),
    .path_in_valid (path_in_valid),
    .reuse_limit   (reuse_limit),
    .rows_done     (rows_done),
    .words_done    (words_done),
    .row_take      (row_take),
    .row_entry     (row_out_entry),
    .stats_wr_valid(stats_wr_valid),
    .stats_wr_take (stats_wr_take),
    .port0_used    (port0_used),
    .port1_used    (port1_used),
    .quant_wr0     (quant_out.wr0_valid),
    .quant_wr1     (quant_out.wr1_valid),
    .fp_wr0        (fp_wr0_valid),
    .fp_wr1        (fp_wr1_valid),
    .advance       (advance),
    .end_fire      (end_fire),
    .rows          (desc_q.rows),
    .stats_finished(stats_wr_finished),
    .out_done      (out_done_q)
);
