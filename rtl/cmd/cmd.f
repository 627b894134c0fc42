rtl/cmd/dv_cmd_pkg.sv
rtl/cmd/dv_cmd_sem.sv
rtl/cmd/dv_cmd_queue.sv
rtl/cmd/dv_cmd_fetch.sv
rtl/cmd/dv_cmd_decode_check.sv
rtl/cmd/dv_cmd_decode_pixels.sv
rtl/cmd/dv_cmd_decode_input.sv
rtl/cmd/dv_cmd_decode_span.sv
rtl/cmd/dv_cmd_decode_result.sv
rtl/cmd/dv_cmd_decode.sv
rtl/cmd/dv_cmd_job.sv
rtl/cmd/dv_cmd.sv
rtl/cmd/dv_regs.sv
