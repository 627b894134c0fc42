[tasks]
ids4
ids16

[options]
mode prove

[engines]
abc pdr

[script]
ids4: read_slang dv_pkg.sv dv_dma_pkg.sv dv_fifo.sv dv_dma_st.sv dv_dma_st_formal.sv --top dv_dma_st_formal -G WR_IDS=4
ids16: read_slang dv_pkg.sv dv_dma_pkg.sv dv_fifo.sv dv_dma_st.sv dv_dma_st_formal.sv --top dv_dma_st_formal -G WR_IDS=16
prep -top dv_dma_st_formal
setundef -init -zero
opt -full
opt_clean

[files]
../../../rtl/common/dv_pkg.sv
../../../rtl/dma/dv_dma_pkg.sv
../../../rtl/common/dv_fifo.sv
../../../rtl/dma/dv_dma_st.sv
dv_dma_st_formal.sv
