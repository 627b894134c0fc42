// Public signals of the softmax element path testbench
`verilator_config

// Testbench ports and wires
public_flat_rw -module "dv_smx_path_tb" -var "*"
