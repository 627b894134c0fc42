// PE checker binding

bind dv_pe dv_pe_checker u_dv_pe_checker (
    .clk(clk),
    .rst_n(rst_n),
    .array_pe_ctl(array_pe_ctl),
    .array_pe_reload_valid(array_pe_reload_valid),
    .entry_buffer(entry_buffer),
    .drain_buffer(u_acc.drain_buffer),
    .merge_ctl(u_acc.tree_acc_ctl_s5),
    .merge_phase_next(u_acc.phase_next),
    .acc_phase(u_acc.acc_phase),
    .merge_operand(u_acc.merge_operand_s5),
    .merge_align(u_acc.merge_align_s5),
    .merge_block_exp(u_acc.tree_acc_block_s5.exp),
    .merge_result_valid(u_acc.result_valid),
    .merge_result(u_acc.result),
    .merge_result_op(u_acc.result_op),
    .merge_tile_done(u_acc.tile_done),
    .merge_done_buffer(u_acc.merge_buffer_a1),
    .pe_array_done_valid(pe_array_done_valid),
    .pe_array_phase0(pe_array_phase0),
    .pe_array_phase1(pe_array_phase1),
    .array_pe_drain_read(array_pe_drain_read),
    .shown_unread(u_acc.shown_unread_q),
    .tile_waiting(u_acc.tile_waiting_q)
);
