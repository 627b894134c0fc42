// Public signals of the command processor testbench
`verilator_config

// Testbench ports and wires
public_flat_rw -module "dv_cmd_tb" -var "*"

// Decoder output
public_flat_rw -module "dv_cmd_decode" -var "dec_job_valid"
public_flat_rw -module "dv_cmd_decode" -var "job_dec_ready"
public_flat_rw -module "dv_cmd_decode" -var "dec_job_entry"
