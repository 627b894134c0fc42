[tasks]
slots2
slots4

[options]
mode bmc
slots2: depth 12
slots4: depth 12

[engines]
abc bmc3

[script]
slots2: read_slang dv_pkg.sv dv_spm_window.sv dv_spm_ret.sv dv_spm_window_formal.sv --top dv_spm_window_formal -G BANKS=2 -G SLOTS=2 -G TAGS=4 -G AGE_LIMIT=4
slots4: read_slang dv_pkg.sv dv_spm_window.sv dv_spm_ret.sv dv_spm_window_formal.sv --top dv_spm_window_formal -G BANKS=2 -G SLOTS=4 -G TAGS=8 -G AGE_LIMIT=4
prep -top dv_spm_window_formal
setundef -init -zero
opt -full
opt_clean

[files]
../../../rtl/common/dv_pkg.sv
../../../rtl/spm/dv_spm_window.sv
../../../rtl/spm/dv_spm_ret.sv
dv_spm_window_formal.sv
