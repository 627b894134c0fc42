// Public signals of the array testbench
`verilator_config

// Testbench ports and wires
public_flat_rw -module "dv_array_tb" -var "*"

// Result writer
public_flat_rw -module "dv_array_writer" -var "last_row_held"
public_flat_rw -module "dv_array_writer" -var "spm_seq_room"
