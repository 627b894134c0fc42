rtl/array/dv_array_pkg.sv
rtl/array/dv_stream_unpack.sv
rtl/array/dv_stream_port.sv
rtl/array/dv_stream_lane.sv
rtl/array/dv_stream_transpose.sv
rtl/array/dv_stream_conv.sv
rtl/array/dv_stream_walk.sv
rtl/array/dv_stream_issue.sv
rtl/array/dv_array_skew.sv
rtl/array/dv_array_grid.sv
rtl/array/dv_array_reload.sv
rtl/array/dv_array_drain.sv
rtl/array/dv_array_writer_runs.sv
rtl/array/dv_array_writer.sv
rtl/array/dv_array.sv
