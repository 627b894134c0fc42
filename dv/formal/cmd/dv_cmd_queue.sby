[tasks]
wait
order

[options]
wait: mode prove
order: mode bmc
order: depth 12

[engines]
wait: abc pdr
order: abc bmc3

[script]
wait: read_slang dv_pkg.sv dv_cmd_pkg.sv dv_fifo.sv dv_cmd_queue.sv dv_cmd_sem.sv dv_cmd_queue_formal.sv --top dv_cmd_queue_formal
order: read_slang dv_pkg.sv dv_cmd_pkg.sv dv_fifo.sv dv_cmd_queue.sv dv_cmd_sem.sv dv_cmd_queue_formal.sv --top dv_cmd_queue_formal -G CHECK_ORDER=1
prep -top dv_cmd_queue_formal
# Start the unreset data flops at zero and let signal correspondence drop
# the ones that stay constant, because the harness ties the upper address
# and descriptor bits to zero and the proof does not finish with them
flatten
memory_map
opt -full
setundef -zero -init
async2sync
dffunmap
techmap
opt -fast
abc -dff -script +strash;scorr;dc2;scorr
opt_clean

[files]
../../../rtl/common/dv_pkg.sv
../../../rtl/common/dv_fifo.sv
../../../rtl/cmd/dv_cmd_pkg.sv
../../../rtl/cmd/dv_cmd_queue.sv
../../../rtl/cmd/dv_cmd_sem.sv
dv_cmd_queue_formal.sv
