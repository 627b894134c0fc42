[tasks]
reduced
medium
shipped_safety
shipped_wait

[options]
mode prove

[engines]
reduced: abc pdr
medium: abc pdr
shipped_safety: abc pdr
shipped_wait: abc pdr

[script]
reduced: read_slang dv_rr_arb.sv dv_spm_arb.sv dv_spm_arb_formal.sv --top dv_spm_arb_formal -G OPERAND_PORTS=3 -G ENGINE_PORTS=2 -G DMA_PORTS=1 -G AGE_LIMIT=4
medium: read_slang dv_rr_arb.sv dv_spm_arb.sv dv_spm_arb_formal.sv --top dv_spm_arb_formal -G OPERAND_PORTS=6 -G ENGINE_PORTS=3 -G DMA_PORTS=2 -G AGE_LIMIT=8
shipped_safety: read_slang dv_rr_arb.sv dv_spm_arb.sv dv_spm_arb_formal.sv --top dv_spm_arb_formal -G OPERAND_PORTS=40 -G ENGINE_PORTS=10 -G DMA_PORTS=4 -G AGE_LIMIT=16 -G CHECK_WAIT=0
shipped_wait: read_slang dv_rr_arb.sv dv_spm_arb.sv dv_spm_arb_formal.sv --top dv_spm_arb_formal -G OPERAND_PORTS=40 -G ENGINE_PORTS=10 -G DMA_PORTS=4 -G AGE_LIMIT=16
prep -top dv_spm_arb_formal

[files]
../../../rtl/common/dv_rr_arb.sv
../../../rtl/spm/dv_spm_arb.sv
dv_spm_arb_formal.sv
