dv/bind/array/dv_array_checker.sv
dv/bind/array/dv_array_writer_checker.sv
dv/bind/array/dv_array_reload_checker.sv
dv/bind/array/dv_stream_lane_checker.sv
dv/bind/array/dv_stream_port_checker.sv
dv/bind/array/dv_stream_transpose_checker.sv
dv/bind/array/dv_array_bind.sv
dv/bind/array/dv_array_cover.sv
dv/bind/array/dv_stream_lane_cover.sv
dv/bind/array/dv_array_drain_cover.sv
dv/bind/array/array_cover_bind.sv
