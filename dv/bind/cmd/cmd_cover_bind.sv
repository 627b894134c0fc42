// Command processor cover point binds

bind dv_cmd_job dv_cmd_cover u_dv_cmd_cover (
    .clk(clk),
    .rst_n(rst_n),
    .dec_job_valid(dec_job_valid),
    .job_dec_ready(job_dec_ready),
    .dec_job_entry(dec_job_entry),
    .queue_job_ready(queue_job_ready),
    .job_regs_err_valid(job_regs_err_valid),
    .job_regs_err(job_regs_err)
);

bind dv_cmd_sem dv_cmd_sem_cover u_dv_cmd_sem_cover (
    .clk(clk),
    .rst_n(rst_n),
    .queue_sem_wait_valid(queue_sem_wait_valid),
    .queue_sem_wait_id(queue_sem_wait_id),
    .queue_sem_wait_count(queue_sem_wait_count),
    .sem_queue_wait_grant(sem_queue_wait_grant),
    .sem_job_overflow(sem_job_overflow),
    .sem_count(sem_count)
);
