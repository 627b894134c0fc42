dv/bind/vq/dv_vq_checker.sv
dv/bind/vq/dv_vq_wr_checker.sv
dv/bind/vq/dv_smx_checker.sv
dv/bind/vq/dv_quant_col_checker.sv
dv/bind/vq/dv_vec_gelu_checker.sv
dv/bind/vq/vq_bind.sv
dv/bind/vq/dv_smx_merge_checker.sv
dv/bind/vq/dv_smx_partials_checker.sv
dv/bind/vq/dv_smx_recip_checker.sv
dv/bind/vq/dv_smx_rowend_checker.sv
dv/bind/vq/smx_rows_bind.sv
dv/bind/vq/dv_vq_cover.sv
dv/bind/vq/vq_cover_bind.sv
dv/bind/vq/dv_smx_path_checker.sv
dv/bind/vq/smx_bind.sv
