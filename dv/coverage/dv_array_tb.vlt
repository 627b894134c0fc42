// Public signals of the array testbench
`verilator_config

// Testbench ports and wires
public_flat_rw -module "dv_array_tb" -var "*"

// Result writer
public_flat_rw -module "dv_array_writer" -var "last_row_held"
public_flat_rw -module "dv_array_writer" -var "spm_seq_room"

// Issue stage outputs, which the sparse step monitor reads
public_flat_rw -module "dv_array" -var "issue_ctl"
public_flat_rw -module "dv_array" -var "issue_a"
public_flat_rw -module "dv_array" -var "issue_a_ext"
public_flat_rw -module "dv_array" -var "issue_b"
public_flat_rw -module "dv_array" -var "issue_b_index"
