rtl/vq/dv_vq_pkg.sv
rtl/vq/dv_smx_pkg.sv
rtl/vq/dv_smx_pow2_table.sv
rtl/vq/dv_smx_const.sv
rtl/vq/dv_smx_score.sv
rtl/vq/dv_smx_pow2.sv
rtl/vq/dv_smx_path.sv
rtl/vq/dv_smx_recip_table.sv
rtl/vq/dv_smx_fadd.sv
rtl/vq/dv_smx_merge.sv
rtl/vq/dv_smx_partials.sv
rtl/vq/dv_smx_recip.sv
rtl/vq/dv_smx_rowend.sv
rtl/vq/dv_vq_seq_col.sv
rtl/vq/dv_vq_seq.sv
rtl/vq/dv_vq_wr.sv
rtl/vq/dv_quant_conv.sv
rtl/vq/dv_quant_pack.sv
rtl/vq/dv_quant_col.sv
rtl/vq/dv_quant.sv
rtl/vq/dv_vec_gelu_table.sv
rtl/vq/dv_vec_csa.sv
rtl/vq/dv_vec_fmul.sv
rtl/vq/dv_vec_fadd.sv
rtl/vq/dv_vec_gelu.sv
rtl/vq/dv_vec_lane.sv
rtl/vq/dv_vec.sv
rtl/vq/dv_smx_seq.sv
rtl/vq/dv_smx_stats.sv
rtl/vq/dv_smx.sv
rtl/vq/dv_vq.sv
