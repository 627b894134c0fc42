// Public signals of the vector and quantizer testbench
`verilator_config

// Testbench ports and wires
public_flat_rw -module "dv_vq_tb" -var "*"

// Read sequencer
public_flat_rw -module "dv_vq_seq" -var "busy"
public_flat_rw -module "dv_vq_seq" -var "group_valid"
public_flat_rw -module "dv_vq_seq" -var "group_ready"
