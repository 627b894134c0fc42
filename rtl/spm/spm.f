rtl/spm/dv_ram_sp.sv
rtl/spm/dv_spm_port.sv
rtl/spm/dv_spm_window.sv
rtl/spm/dv_spm_arb.sv
rtl/spm/dv_spm_bank.sv
rtl/spm/dv_spm_ret.sv
rtl/spm/dv_spm.sv
