dv/bind/spm/dv_spm_checker.sv
dv/bind/spm/dv_spm_port_checker.sv
dv/bind/spm/dv_spm_arb_checker.sv
dv/bind/spm/dv_spm_bank_checker.sv
dv/bind/spm/dv_spm_window_checker.sv
dv/bind/spm/dv_ram_sp_checker.sv
dv/bind/spm/spm_bind.sv
dv/bind/spm/dv_spm_cover.sv
dv/bind/spm/spm_cover_bind.sv
