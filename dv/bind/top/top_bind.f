dv/bind/top/dv_top_spm_probe.sv
dv/bind/top/dv_top_sem_probe.sv
dv/bind/top/dv_npu_top_checker.sv
dv/bind/top/top_bind.sv
