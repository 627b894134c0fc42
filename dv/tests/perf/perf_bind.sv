// Rate probe of the shipped-size rate tests

bind dv_npu_top dv_perf_probe u_dv_perf_probe (
    .clk           (clk),
    .rst_n         (rst_n),
    .array_step    (u_array.array_regs_step),
    .port_spm_valid(u_spm.port_spm_valid),
    .spm_port_ready(u_spm.spm_port_ready),
    .arid          (m_axi_arid),
    .araddr        (m_axi_araddr),
    .arvalid       (m_axi_arvalid),
    .arready       (m_axi_arready),
    .rid           (m_axi_rid),
    .rvalid        (m_axi_rvalid),
    .rready        (m_axi_rready),
    .bid           (m_axi_bid),
    .bvalid        (m_axi_bvalid),
    .bready        (m_axi_bready),
    .awid          (m_axi_awid),
    .awvalid       (m_axi_awvalid),
    .awready       (m_axi_awready),
    .wvalid        (m_axi_wvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_wready (s_axil_wready),
    .s_axil_arready(s_axil_arready),
    .s_axil_bvalid (s_axil_bvalid),
    .s_axil_rvalid (s_axil_rvalid),
    .irq           (irq)
);
