// Public ports of the FIFO
`verilator_config

public_flat_rw -module "dv_fifo" -var "clk"
public_flat_rw -module "dv_fifo" -var "rst_n"
public_flat_rw -module "dv_fifo" -var "in_valid"
public_flat_rw -module "dv_fifo" -var "in_ready"
public_flat_rw -module "dv_fifo" -var "in_data"
public_flat_rw -module "dv_fifo" -var "out_valid"
public_flat_rw -module "dv_fifo" -var "out_ready"
public_flat_rw -module "dv_fifo" -var "out_data"
public_flat_rw -module "dv_fifo" -var "count"
