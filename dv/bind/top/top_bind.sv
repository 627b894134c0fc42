// Top-level probes and checkers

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

bind dv_npu_top dv_npu_top_checker u_dv_npu_top_checker (
    .clk           (clk),
    .rst_sync_n    (rst_sync_n),
    .m_axi_awvalid (m_axi_awvalid),
    .m_axi_wvalid  (m_axi_wvalid),
    .m_axi_bready  (m_axi_bready),
    .m_axi_arvalid (m_axi_arvalid),
    .m_axi_rready  (m_axi_rready),
    .s_axil_awready(s_axil_awready),
    .s_axil_wready (s_axil_wready),
    .s_axil_bvalid (s_axil_bvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_rvalid (s_axil_rvalid),
    .irq           (irq)
);
