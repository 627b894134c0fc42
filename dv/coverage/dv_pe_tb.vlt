// Public signals of the PE testbench
`verilator_config

// Testbench ports and wires
public_flat_rw -module "dv_pe_tb" -var "*"
