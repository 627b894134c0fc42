// Command processor checkers

bind dv_cmd_sem dv_cmd_sem_checker u_dv_cmd_sem_checker (
    .clk(clk),
    .rst_n(rst_n),
    .job_sem_clear(job_sem_clear),
    .queue_sem_inc_valid(queue_sem_inc_valid),
    .queue_sem_inc_id(queue_sem_inc_id),
    .queue_sem_wait_valid(queue_sem_wait_valid),
    .queue_sem_wait_id(queue_sem_wait_id),
    .queue_sem_wait_count(queue_sem_wait_count),
    .sem_queue_wait_grant(sem_queue_wait_grant),
    .sem_job_overflow(sem_job_overflow),
    .sem_count(sem_count)
);

bind dv_cmd_queue dv_cmd_queue_checker u_dv_cmd_queue_checker (
    .clk(clk),
    .rst_n(rst_n),
    .job_queue_abort(job_queue_abort),
    .cmd_eng_cmd_valid(cmd_eng_cmd_valid),
    .eng_cmd_cmd_ready(eng_cmd_cmd_ready),
    .cmd_eng_cmd(cmd_eng_cmd),
    .eng_cmd_done_valid(eng_cmd_done_valid),
    .eng_cmd_done(eng_cmd_done),
    .eng_cmd_idle(eng_cmd_idle),
    .queue_sem_wait_valid(queue_sem_wait_valid),
    .sem_queue_wait_grant(sem_queue_wait_grant),
    .flight_valid_q(flight_valid_q),
    .flight_conflict(flight_conflict),
    .flight_oldest(flight_meta_q[flight_rd_ptr_q]),
    .queue_head_valid(queue_head_valid),
    .queue_head_footprint(queue_head_meta.footprint),
    .flight_meta(flight_meta_q),
    .queue_job_empty(queue_job_empty),
    .disp_queue_valid(disp_queue_valid),
    .queue_disp_ready(queue_disp_ready),
    .disp_queue_meta(disp_queue_meta),
    .queue_sem_wait_id(queue_sem_wait_id),
    .queue_sem_wait_count(queue_sem_wait_count),
    .queue_sem_inc_valid(queue_sem_inc_valid),
    .queue_sem_inc_id(queue_sem_inc_id),
    .queue_job_retired(queue_job_retired),
    // Reach up to the semaphores beside the queues
    .sem_count(u_sem.sem_count)
);

bind dv_cmd dv_cmd_checker u_dv_cmd_checker (
    .clk(clk),
    .rst_n(rst_n),
    .cmd_mux_ar(cmd_mux_ar),
    .cmd_mux_ar_valid(cmd_mux_ar_valid),
    .mux_cmd_ar_ready(mux_cmd_ar_ready),
    .mux_cmd_r_valid(mux_cmd_r_valid),
    .cmd_mux_r_ready(cmd_mux_r_ready),
    .cmd_mux_aw(cmd_mux_aw),
    .cmd_mux_aw_valid(cmd_mux_aw_valid),
    .mux_cmd_aw_ready(mux_cmd_aw_ready),
    .cmd_mux_w(cmd_mux_w),
    .cmd_mux_w_valid(cmd_mux_w_valid),
    .mux_cmd_w_ready(mux_cmd_w_ready),
    .cmd_dma_abort(cmd_dma_abort),
    .cmd_array_abort(cmd_array_abort),
    .cmd_vq_abort(cmd_vq_abort),
    .dma_cmd_idle(dma_cmd_idle),
    .array_cmd_idle(array_cmd_idle),
    .vq_cmd_idle(vq_cmd_idle),
    .cmd_regs_stopped(cmd_regs_stopped),
    .cmd_regs_head_valid(cmd_regs_head_valid),
    .cmd_regs_halt(cmd_regs_halt),
    .cmd_regs_job_ok(cmd_regs_job_ok),
    .cmd_regs_retired(cmd_regs_retired),
    .job_length(u_job.job_length_q)
);

bind dv_regs dv_regs_checker u_dv_regs_checker (
    .clk(clk),
    .rst_n(rst_n),
    .s_axil_awready(s_axil_awready),
    .s_axil_wready(s_axil_wready),
    .s_axil_arready(s_axil_arready),
    .s_axil_bresp(s_axil_bresp),
    .s_axil_bvalid(s_axil_bvalid),
    .s_axil_bready(s_axil_bready),
    .s_axil_rdata(s_axil_rdata),
    .s_axil_rresp(s_axil_rresp),
    .s_axil_rvalid(s_axil_rvalid),
    .s_axil_rready(s_axil_rready),
    .irq(irq)
);
