dv/bind/cmd/dv_cmd_sem_checker.sv
dv/bind/cmd/dv_cmd_queue_checker.sv
dv/bind/cmd/dv_cmd_checker.sv
dv/bind/cmd/dv_regs_checker.sv
dv/bind/cmd/cmd_bind.sv
dv/bind/cmd/dv_cmd_cover.sv
dv/bind/cmd/dv_cmd_sem_cover.sv
dv/bind/cmd/cmd_cover_bind.sv
