// Scratchpad cover point binds

bind dv_spm_arb dv_spm_cover #(
    .OPERAND_PORTS(OPERAND_PORTS),
    .ENGINE_PORTS (ENGINE_PORTS),
    .DMA_PORTS    (DMA_PORTS)
) u_dv_spm_cover (
    .clk(clk),
    .rst_n(rst_n),
    .grant(arb_port_grant),
    .urgent(port_arb_urgent),
    .partial(port_arb_partial)
);
