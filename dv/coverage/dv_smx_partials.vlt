// Public ports of the softmax row partials
`verilator_config

public_flat_rw -module "dv_smx_partials" -var "clk"
public_flat_rw -module "dv_smx_partials" -var "rst_n"
public_flat_rw -module "dv_smx_partials" -var "enable"
public_flat_rw -module "dv_smx_partials" -var "chunk_valid_c0"
public_flat_rw -module "dv_smx_partials" -var "chunk_first_c0"
public_flat_rw -module "dv_smx_partials" -var "chunk_last_c0"
public_flat_rw -module "dv_smx_partials" -var "chunk_pair_c0"
public_flat_rw -module "dv_smx_partials" -var "chunk_tag_c0"
public_flat_rw -module "dv_smx_partials" -var "row_valid_c5"
public_flat_rw -module "dv_smx_partials" -var "row_partials_c5"
public_flat_rw -module "dv_smx_partials" -var "row_tag_c5"
