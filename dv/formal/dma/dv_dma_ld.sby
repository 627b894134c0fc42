[tasks]
ids4
ids32

[options]
mode prove

[engines]
abc pdr

[script]
ids4: read_slang dv_pkg.sv dv_dma_pkg.sv dv_fifo.sv dv_dma_ld.sv dv_dma_ld_formal.sv --top dv_dma_ld_formal -G RD_IDS=4
ids32: read_slang dv_pkg.sv dv_dma_pkg.sv dv_fifo.sv dv_dma_ld.sv dv_dma_ld_formal.sv --top dv_dma_ld_formal -G RD_IDS=32
prep -top dv_dma_ld_formal
setundef -init -zero
opt -full
opt_clean

[files]
../../../rtl/common/dv_pkg.sv
../../../rtl/dma/dv_dma_pkg.sv
../../../rtl/common/dv_fifo.sv
../../../rtl/dma/dv_dma_ld.sv
dv_dma_ld_formal.sv
