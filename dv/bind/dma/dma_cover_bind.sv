// DMA cover point binds

bind dv_dma_walk dv_dma_cover u_dv_dma_cover (
    .clk(clk),
    .rst_n(rst_n),
    .walk_abort(abort),
    .walk_state(walk_state_q),
    .walk_emit(walk_emit),
    .walk_last_row(walk_last_row),
    .walk_row_merge(walk_row_merge_q),
    .walk_all_merge(walk_all_merge),
    .walk_row_carry(walk_row_mem_low[STRIDE_W]),
    .walk_plane_carry(walk_plane_mem_low[STRIDE_W])
);

bind dv_dma_split dv_dma_split_cover u_dv_dma_split_cover (
    .clk(clk),
    .rst_n(rst_n),
    .emit(emit),
    .seg_done(seg_done),
    .page_carry(page_next[PAGE_W]),
    .mid_wrap(mid_wrap)
);
