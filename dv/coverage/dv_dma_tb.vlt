// Public signals of the DMA testbench
`verilator_config

// Testbench ports and wires
public_flat_rw -module "dv_dma_tb" -var "*"
