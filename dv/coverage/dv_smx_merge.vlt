// Public ports of the softmax merge stage
`verilator_config

public_flat_rw -module "dv_smx_merge" -var "clk"
public_flat_rw -module "dv_smx_merge" -var "rst_n"
public_flat_rw -module "dv_smx_merge" -var "enable"
public_flat_rw -module "dv_smx_merge" -var "merge_valid_m0"
public_flat_rw -module "dv_smx_merge" -var "merge_a_m0"
public_flat_rw -module "dv_smx_merge" -var "merge_b_m0"
public_flat_rw -module "dv_smx_merge" -var "merge_tag_m0"
public_flat_rw -module "dv_smx_merge" -var "merge_valid_m4"
public_flat_rw -module "dv_smx_merge" -var "merge_sum_m4"
public_flat_rw -module "dv_smx_merge" -var "merge_tag_m4"
