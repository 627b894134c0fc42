// Top-level probes for the semaphore monitor

bind dv_spm dv_top_spm_probe u_dv_top_spm_probe (
    .clk           (clk),
    .rst_n         (rst_n),
    .port_spm_valid(port_spm_valid),
    .spm_port_ready(spm_port_ready),
    .port_spm_req  (port_spm_req)
);

bind dv_cmd_sem dv_top_sem_probe u_dv_top_sem_probe (
    .clk                 (clk),
    .rst_n               (rst_n),
    .job_sem_clear       (job_sem_clear),
    .queue_sem_wait_valid(queue_sem_wait_valid),
    .queue_sem_wait_id   (queue_sem_wait_id),
    .queue_sem_wait_count(queue_sem_wait_count),
    .sem_queue_wait_grant(sem_queue_wait_grant),
    .sem_count           (sem_count)
);
