dv/bind/dma/dv_dma_checker.sv
dv/bind/dma/dv_dma_ld_checker.sv
dv/bind/dma/dv_dma_split_checker.sv
dv/bind/dma/dv_dma_st_checker.sv
dv/bind/dma/dv_axi_mux_checker.sv
dv/bind/dma/dma_bind.sv
dv/bind/dma/dv_dma_cover.sv
dv/bind/dma/dv_dma_split_cover.sv
dv/bind/dma/dma_cover_bind.sv
