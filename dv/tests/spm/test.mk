# Scratchpad unit tests

SPM_TB_FILES := rtl/common/common.f rtl/spm/spm.f dv/bind/spm/spm_bind.f dv/tests/spm/dv_spm_tb.sv

# Reduced size, four banks of 256 words, from a random start state
TESTS += spm_reduced
spm_reduced_KIND := sv
spm_reduced_TOP := dv_spm_tb
spm_reduced_FILES := $(SPM_TB_FILES)
spm_reduced_PARAMS := BANKS=4 BANK_WORDS=256
spm_reduced_PLUSARGS := +cycles=4000
spm_reduced_RANDOM_INIT := dv_spm
spm_reduced_SEED := 11

# Eight banks of 512 words, two macros a bank
TESTS += spm_eight_banks
spm_eight_banks_KIND := sv
spm_eight_banks_TOP := dv_spm_tb
spm_eight_banks_FILES := $(SPM_TB_FILES)
spm_eight_banks_PARAMS := BANKS=8 BANK_WORDS=512
spm_eight_banks_PLUSARGS := +cycles=4000
spm_eight_banks_SEED := 23

# Shipped size
TESTS += spm_full
spm_full_KIND := sv
spm_full_TOP := dv_spm_tb
spm_full_FILES := $(SPM_TB_FILES)
spm_full_PARAMS := BANKS=32 BANK_WORDS=1024
spm_full_PLUSARGS := +cycles=3000
spm_full_SEED := 37

# Full and partial writes cut by a reset between clock edges, two macros a bank
TESTS += spm_reset_cut
spm_reset_cut_KIND := sv
spm_reset_cut_TOP := dv_spm_tb
spm_reset_cut_FILES := $(SPM_TB_FILES)
spm_reset_cut_PARAMS := BANKS=8 BANK_WORDS=512
spm_reset_cut_PLUSARGS := +cut_rounds=200
spm_reset_cut_SEED := 5

# Joined reads of one word on the second A ports, at once, staggered and
# contended, with writes of the word before and after, at the shipped size
TESTS += spm_join
spm_join_KIND := sv
spm_join_TOP := dv_spm_tb
spm_join_FILES := $(SPM_TB_FILES)
spm_join_PARAMS := BANKS=32 BANK_WORDS=1024
spm_join_PLUSARGS := +join_rounds=20
spm_join_SEED := 41
