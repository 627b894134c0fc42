// Array engine checker binds

bind dv_array dv_array_checker #(
    .ROWS(ROWS),
    .COLS(COLS)
) u_dv_array_checker (
    .clk                          (clk),
    .rst_n                        (rst_n),
    .cmd_array_abort              (cmd_array_abort),
    .cmd_array_cmd_valid          (cmd_array_cmd_valid),
    .array_cmd_cmd_ready          (array_cmd_cmd_ready),
    .array_cmd_done_valid         (array_cmd_done_valid),
    .array_cmd_idle               (array_cmd_idle),
    .issue_ctl                    (issue_ctl),
    .skew_ctl                     (skew_ctl),
    .issue_a                      (issue_a),
    .issue_a_ext                  (issue_a_ext),
    .skew_a                       (skew_a),
    .skew_a_ext                   (skew_a_ext),
    .grid_b                       (u_grid.pe_b),
    .grid_b_index                 (u_grid.pe_b_index),
    .array_spm_a_valid            (array_spm_a_valid),
    .array_spm_a_second_valid     (array_spm_a_second_valid),
    .array_spm_b_valid            (array_spm_b_valid),
    .array_spm_reload_valid       (array_spm_reload_valid),
    .array_spm_reload_second_valid(array_spm_reload_second_valid),
    .array_spm_drain_valid        (writer_spm_valid),
    .spm_array_drain_ready        (spm_writer_ready),
    .array_spm_drain_req          (writer_spm_req),
    .drain_pending                (u_drain.pending_q),
    .drain_row_read               (u_drain.row_read),
    .drain_row                    (drain_row),
    .drain_grid_read              (drain_grid_read),
    .drain_tile_drained           (drain_tile_drained),
    .writer_outstanding           (u_writer.outstanding),
    .writer_head_committed        (u_writer.spm_reached && u_writer.mem_reached),
    .writer_retire_valid          (u_writer.retire_valid),
    .writer_spm_ahead             (u_writer.spm_ahead),
    .writer_mem_ahead             (u_writer.mem_ahead),
    .spm_array_drain_rsp          (spm_writer_rsp),
    .array_mux_aw_valid           (array_mux_aw_valid),
    .mux_array_aw_ready           (mux_array_aw_ready),
    .array_mux_aw                 (array_mux_aw),
    .array_mux_w_valid            (array_mux_w_valid),
    .mux_array_w_ready            (mux_array_w_ready),
    .array_mux_w                  (array_mux_w),
    .array_mux_b_ready            (array_mux_b_ready),
    .issue_busy                   (u_issue.busy_q),
    .issue_last_step              (u_issue.last_step),
    .issue_slot_free              (u_issue.slot_free_q)
);

bind dv_stream_lane dv_stream_lane_checker u_dv_stream_lane_checker (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .flush                  (flush),
    .unpack_tile_valid      (unpack_tile_valid),
    .unpack_tile_active     (unpack_tile.active),
    .unpack_tile_sparse     (unpack_tile.sparse),
    .unpack_tile_words      (unpack_tile.row_words),
    .unpack_tile_index_words(unpack_tile.index_words),
    .unpack_tile_done       (unpack_tile_done),
    .data_pop               (data_pop),
    .data_valid             (data_valid),
    .index_pop              (index_pop),
    .index_valid            (index_valid)
);

bind dv_stream_port dv_stream_port_checker u_dv_stream_port_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .port_spm_req_valid (port_spm_req_valid),
    .spm_port_req_ready (spm_port_req_ready),
    .port_spm_req       (port_spm_req),
    .tag_in_ready       (tag_in_ready),
    .tag_push           (tag_push),
    .data_fifo_in_ready (data_fifo_in_ready),
    .data_fifo_push     (data_push),
    .scale_fifo_in_ready(scale_fifo_in_ready),
    .scale_fifo_push    (scale_push),
    .index_fifo_in_ready(index_fifo_in_ready),
    .index_fifo_push    (index_push),
    .tag_out_valid      (tag_out_valid),
    .rsp_rvalid         (spm_port_rsp.rvalid),
    .data_resv          (32'(data_resv_q)),
    .data_fifo_count    (32'(data_count))
);

bind dv_stream_transpose dv_stream_transpose_checker #(
    .LANES    (LANES),
    .DEPTH    (DEPTH),
    .SEG_DEPTH(SEG_DEPTH)
) u_dv_stream_transpose_checker (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .flush                  (flush),
    .seg_wr_ptr             (seg_wr_ptr_q),
    .seg_asm_ptr            (seg_asm_ptr_q),
    .seg_rd_ptr             (seg_rd_ptr_q),
    .rd_take                (rd_take),
    .rsp_valid              (lane_trans_rsp_valid),
    .tag_room               (rd_tag_room),
    .data_room              (rd_data_room),
    .rd_resv                (rd_resv_q),
    .trans_issue_block_valid(trans_issue_block_valid),
    .issue_trans_block_ready(issue_trans_block_ready),
    .trans_issue_block_data (trans_issue_block_data)
);

bind dv_array_writer dv_array_writer_checker u_dv_array_writer_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .flush         (flush),
    .retire_valid  (retire_valid),
    .spm_distance  (spm_distance),
    .mem_distance  (mem_distance),
    .mem_take      (mem_take),
    .mem_addr_low  (row_head.mem_addr[1:0]),
    .mem_track_miss(mem_track_miss),
    .done_valid    (writer_cmd_done_valid),
    .head_error    (head_error),
    .fault_ready   (mem_fault_ready),
    .last_row_held (last_row_held),
    .write_take    ((|req_take) || mem_take),
    .spm_take      (req_take),
    .spm_wdone     ({spm_writer_rsp[1].wdone, spm_writer_rsp[0].wdone}),
    .spm_valid     (writer_spm_req_valid),
    .spm_ready     (spm_writer_req_ready),
    .retire_push   (retire_push),
    .retire_full   (!retire_in_ready)
);

bind dv_array_reload dv_array_reload_checker #(
    .ROWS      (ROWS),
    .DATA_DEPTH(DATA_DEPTH)
) u_dv_array_reload_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .flush     (flush),
    .req_take  (req_take),
    .req_free  (req_load),
    .req_valid (reload_spm_req_valid),
    .req_ready (spm_reload_req_ready),
    .req_addr  (req_addr_q),
    .rsp_valid ({spm_reload_rsp[1].rvalid, spm_reload_rsp[0].rvalid}),
    .tag_valid (tag_valid),
    .tag_slot  (tag_slot),
    .slot_full (slot_full_q),
    .pop_slot  (pop_slot_q),
    .fetch_row (fetch_row_q),
    .fetch_done(fetch_done),
    .fetch_load(fetch_tile.acc_load),
    .fetch_rows(fetch_tile.rows),
    .data_pop  (data_pop && !flush),
    .pass_tile (pass_tile),
    .pass_load (apply_tile.acc_load),
    .pass_rows (apply_tile.rows)
);
