// Public ports of the softmax reciprocal
`verilator_config

public_flat_rw -module "dv_smx_recip" -var "clk"
public_flat_rw -module "dv_smx_recip" -var "rst_n"
public_flat_rw -module "dv_smx_recip" -var "enable"
public_flat_rw -module "dv_smx_recip" -var "recip_valid_r0"
public_flat_rw -module "dv_smx_recip" -var "recip_d_r0"
public_flat_rw -module "dv_smx_recip" -var "recip_tag_r0"
public_flat_rw -module "dv_smx_recip" -var "recip_valid_r8"
public_flat_rw -module "dv_smx_recip" -var "recip_value_r8"
public_flat_rw -module "dv_smx_recip" -var "recip_tag_r8"
