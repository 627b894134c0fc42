rtl/pe/dv_pe_pkg.sv
rtl/pe/dv_pe_lzc.sv
rtl/pe/dv_pe_csa42.sv
rtl/pe/dv_pe_submul.sv
rtl/pe/dv_pe_sparse.sv
rtl/pe/dv_pe_exp.sv
rtl/pe/dv_pe_dec.sv
rtl/pe/dv_pe_mul.sv
rtl/pe/dv_pe_tree.sv
rtl/pe/dv_pe_add.sv
rtl/pe/dv_pe_fadd_core.sv
rtl/pe/dv_pe_fadd.sv
rtl/pe/dv_pe_acc.sv
rtl/pe/dv_pe.sv
