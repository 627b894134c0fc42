// Public ports of the softmax row end
`verilator_config

public_flat_rw -module "dv_smx_rowend" -var "clk"
public_flat_rw -module "dv_smx_rowend" -var "rst_n"
public_flat_rw -module "dv_smx_rowend" -var "enable"
public_flat_rw -module "dv_smx_rowend" -var "row_valid_e0"
public_flat_rw -module "dv_smx_rowend" -var "row_partials_e0"
public_flat_rw -module "dv_smx_rowend" -var "row_old_m_e0"
public_flat_rw -module "dv_smx_rowend" -var "row_old_d_e0"
public_flat_rw -module "dv_smx_rowend" -var "row_init_e0"
public_flat_rw -module "dv_smx_rowend" -var "row_tag_e0"
public_flat_rw -module "dv_smx_rowend" -var "stats_valid_e20"
public_flat_rw -module "dv_smx_rowend" -var "stats_row_e20"
public_flat_rw -module "dv_smx_rowend" -var "stats_tag_e20"
