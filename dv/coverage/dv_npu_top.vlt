// Public signals of the top-level testbench
`verilator_config

// Ports
public_flat_rw -module "dv_npu_top" -var "clk"
public_flat_rw -module "dv_npu_top" -var "rst_n"
public_flat_rw -module "dv_npu_top" -var "irq"
public_flat_rw -module "dv_npu_top" -var "s_axil_*"
public_flat_rw -module "dv_npu_top" -var "m_axi_*"

// Abort and idle wires
public_flat_rw -module "dv_npu_top" -var "cmd_array_abort"
public_flat_rw -module "dv_npu_top" -var "cmd_dma_abort"
public_flat_rw -module "dv_npu_top" -var "cmd_vq_abort"
public_flat_rw -module "dv_npu_top" -var "vq_cmd_idle"

// Reset synchronizer
public_flat_rw -module "dv_rst_sync" -var "sync_chain_q"

// Semaphores
public_flat_rw -module "dv_cmd_sem" -var "rst_n"
public_flat_rw -module "dv_cmd_sem" -var "queue_sem_wait_valid"
public_flat_rw -module "dv_cmd_sem" -var "queue_sem_wait_id"
public_flat_rw -module "dv_cmd_sem" -var "queue_sem_wait_count"
public_flat_rw -module "dv_cmd_sem" -var "sem_count"

// Array step, result writer and scratchpad ports
public_flat_rw -module "dv_array" -var "array_regs_step"
public_flat_rw -module "dv_array_writer" -var "writer_drain_row_count"
public_flat_rw -module "dv_spm" -var "port_spm_valid"
public_flat_rw -module "dv_spm" -var "spm_port_ready"
public_flat_rw -module "dv_spm_window" -var "slot_valid_q"

// Bound checkers and probes
public_flat_rw -module "dv_array_checker" -var "cmd_array_cmd_valid"
public_flat_rw -module "dv_array_checker" -var "array_cmd_cmd_ready"
public_flat_rw -module "dv_array_checker" -var "cmd_array_abort"
public_flat_rw -module "dv_array_checker" -var "array_mux_aw_valid"
public_flat_rw -module "dv_array_checker" -var "mux_array_aw_ready"
public_flat_rw -module "dv_cmd_checker" -var "cmd_dma_abort"
public_flat_rw -module "dv_cmd_queue_checker" -var "cmd_eng_cmd_valid"
public_flat_rw -module "dv_cmd_queue_checker" -var "eng_cmd_cmd_ready"
public_flat_rw -module "dv_cmd_queue_checker" -var "cmd_eng_cmd"
public_flat_rw -module "dv_cmd_queue_checker" -var "eng_cmd_done_valid"
public_flat_rw -module "dv_cmd_queue_checker" -var "eng_cmd_done"
public_flat_rw -module "dv_dma_checker" -var "cmd_dma_cmd_valid"
public_flat_rw -module "dv_dma_checker" -var "dma_cmd_cmd_ready"
public_flat_rw -module "dv_quant_col_checker" -var "tile_full"
public_flat_rw -module "dv_smx_checker" -var "busy"
public_flat_rw -module "dv_smx_checker" -var "abort"
public_flat_rw -module "dv_vq_checker" -var "abort"
public_flat_rw -module "dv_vq_checker" -var "cmd_valid"
public_flat_rw -module "dv_vq_checker" -var "cmd_ready"
public_flat_rw -module "dv_vq_checker" -var "done_valid"
public_flat_rw -module "dv_vq_checker" -var "wr_valid"
public_flat_rw -module "dv_vq_checker" -var "wr_ready"
public_flat_rw -module "dv_vq_checker" -var "factor_load"
public_flat_rw -module "dv_vq_checker" -var "factor_fill"
public_flat_rw -module "dv_vq_checker" -var "factor_used"
public_flat_rw -module "dv_top_spm_probe" -var "probe_take"
public_flat_rw -module "dv_top_spm_probe" -var "probe_addr"
public_flat_rw -module "dv_top_sem_probe" -var "probe_grant"
public_flat_rw -module "dv_top_sem_probe" -var "probe_sem"
public_flat_rw -module "dv_top_sem_probe" -var "probe_count"
