// Scratchpad checkers

bind dv_spm dv_spm_checker #(
    .JOIN_PORTS(JOIN_PORTS)
) u_dv_spm_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .port_spm_valid (port_spm_valid),
    .spm_port_ready (spm_port_ready),
    .port_spm_req   (port_spm_req),
    .spm_port_rsp   (spm_port_rsp),
    .port_bank_valid(port_bank_valid),
    .port_bank_write(port_bank_write),
    .port_bank_addr (port_bank_addr),
    .xbar_port_grant(xbar_port_grant),
    .queue_port_take(queue_port_take),
    .join_port_take (join_port_take)
);

bind dv_spm_port dv_spm_port_checker #(
    .BANK_W(BANK_W)
) u_dv_spm_port_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .port_spm_valid   (port_spm_valid),
    .spm_port_ready   (spm_port_ready),
    .port_spm_req     (port_spm_req),
    .port_bank_valid  (port_bank_valid),
    .port_bank_index  (port_bank_index),
    .port_bank_addr   (port_bank_addr),
    .port_bank_write  (port_bank_write),
    .port_bank_partial(port_bank_partial),
    .bank_port_grant  (bank_port_grant),
    .queue_count_q    (queue_count_q)
);

bind dv_spm_arb dv_spm_arb_checker #(
    .OPERAND_PORTS(OPERAND_PORTS),
    .ENGINE_PORTS (ENGINE_PORTS),
    .DMA_PORTS    (DMA_PORTS),
    .JOIN_FIRST   (dv_pkg::SPM_PORT_A_SECOND0),
    .JOIN_PORTS   (dv_pkg::SPM_PORT_B0 - dv_pkg::SPM_PORT_A_SECOND0)
) u_dv_spm_arb_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .port_arb_req     (port_arb_req),
    .port_arb_urgent  (port_arb_urgent),
    .port_arb_partial (port_arb_partial),
    .arb_port_grant   (arb_port_grant),
    .arb_operand_grant(arb_operand_grant),
    .arb_operand_open (arb_operand_open),
    .arb_last_urgent_q(arb_last_urgent_q)
);

bind dv_spm_bank dv_spm_bank_checker #(
    .MACROS(MACROS),
    .ADDR_W(MACRO_ADDR_W)
) u_dv_spm_bank_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .ram_ce_q  (ram_ce_q),
    .ram_we_q  (ram_we_q),
    .ram_addr_q(ram_addr_q),
    .ram_read_q(ram_read_q),
    .ram_rmw_q (ram_rmw_q)
);

bind dv_spm_window dv_spm_window_checker #(
    .BANKS       (BANKS),
    .SLOTS       (SLOTS),
    .TAGS        (TAGS),
    .TAG_W       (TAG_W),
    .COUNT_W     (COUNT_W),
    .SLOT_COUNT_W($clog2(SLOTS + 1)),
    .BANK_W      (BANK_W)
) u_dv_spm_window_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .port_spm_valid   (port_spm_valid),
    .spm_port_ready   (spm_port_ready),
    .port_spm_req     (port_spm_req),
    .window_bank_req  (window_bank_req),
    .bank_window_grant(bank_window_grant),
    .window_ret_read  (window_ret_read),
    .window_port_wdone(window_port_wdone),
    .slot_valid_q     (slot_valid_q),
    .slot_write_q     (slot_write_q),
    .slot_eligible    (slot_eligible),
    .slot_grant       (slot_grant),
    .slot_push        (slot_push),
    .slot_tag_q       (slot_tag_q),
    .slot_bank_q      (slot_bank_q),
    .tag_retire       (tag_retire),
    .retire_head_q    (retire_head_q),
    .tag_count_q      (tag_count_q),
    .retire_writes    (retire_writes)
);

bind dv_ram_sp dv_ram_sp_checker #(
    .ADDR_W(ADDR_W),
    .WIDTH (WIDTH)
) u_dv_ram_sp_checker (
    .clk      (clk),
    .ram_ce   (ram_ce),
    .ram_we   (ram_we),
    .ram_addr (ram_addr),
    .ram_wdata(ram_wdata)
);
