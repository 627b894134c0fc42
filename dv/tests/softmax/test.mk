# SOFTMAX and VEC row scale tests of dv_npu_top

SOFTMAX_BINDS := dv/bind/common/common_bind.f dv/bind/spm/spm_bind.f dv/bind/dma/dma_bind.f \
  dv/bind/pe/pe_bind.f dv/bind/array/array_bind.f dv/bind/vq/vq_bind.f dv/bind/cmd/cmd_bind.f

# Start the SRAM macros from random values and every other flop from X, as the top tests do
SOFTMAX_RANDOM_INIT := dv_ram_sp
ifeq ($(SIM),verilator)
SOFTMAX_RANDOM_INIT :=
endif

SOFTMAX_REDUCED := ROWS=4 COLS=2 BANKS=4 BANK_WORDS=256
SOFTMAX_REDUCED_ENV := NPU_ROWS=4 NPU_COLS=2 NPU_BANKS=4 NPU_BANK_WORDS=256

# The rate tables need 256 rows of 256 FP32 scores in the scratchpad, so the
# rate test keeps the 4x2 array and the shipped 32 banks, at 512 words each
SOFTMAX_RATE_SIZE := ROWS=4 COLS=2 BANKS=32 BANK_WORDS=512
SOFTMAX_RATE_SIZE_ENV := NPU_ROWS=4 NPU_COLS=2 NPU_BANKS=32 NPU_BANK_WORDS=512

# Register one test: $1 test name, $2 cocotb test, $3 seed, $4 TRAINING, $5 module, $6 sizes, $7 sizes for the testbench
define softmax_test
TESTS += $1
$1_KIND := cocotb
$1_TOP := dv_npu_top
$1_FILES := rtl/top/top.f $(SOFTMAX_BINDS)
$1_MODULE := $5
$1_DIR := dv/tests/softmax
$1_TESTCASE := \.$2$$$$
$1_PARAMS := TRAINING=$4 $6
$1_ENV := NPU_TRAINING=$4 $7
$1_SEED := $3
$1_RANDOM_INIT := $(SOFTMAX_RANDOM_INIT)
endef

define softmax_reduced_test
$(call softmax_test,$1,$2,$3,$4,test_softmax,$(SOFTMAX_REDUCED),$(SOFTMAX_REDUCED_ENV))
endef

# Rows of 1 to 4,096 scores against float64
$(eval $(call softmax_reduced_test,softmax_rows_short,single_rows_short,401,0))
$(eval $(call softmax_reduced_test,softmax_rows_long,single_rows_long,402,0))
$(eval $(call softmax_reduced_test,softmax_rows_subnormal,rows_subnormal,410,0))
$(eval $(call softmax_reduced_test,softmax_rows_many,rows_many,414,0))

# Tiled attention against float64 attention on the dequantized operands
$(eval $(call softmax_reduced_test,softmax_attention_open,attention_open,403,0))
$(eval $(call softmax_reduced_test,softmax_attention_masked,attention_masked,404,0))

# Special values, flags, traps, MX results, legality, chains under memory timings, stochastic rounding,
# a read error in mid-SOFTMAX
$(eval $(call softmax_reduced_test,softmax_specials,specials,405,0))
$(eval $(call softmax_reduced_test,softmax_rejects,rejects,406,0))
$(eval $(call softmax_reduced_test,softmax_chain_timing,chain_timing,407,0))
$(eval $(call softmax_reduced_test,softmax_stochastic,stochastic,408,1))
$(eval $(call softmax_reduced_test,softmax_abort,abort,415,0))

# Rates of SOFTMAX and of the VEC row scale
define softmax_rate_test
$(call softmax_test,$1,$2,$3,0,test_softmax_rate,$(SOFTMAX_RATE_SIZE),$(SOFTMAX_RATE_SIZE_ENV))
$1_TIMEOUT := 600
endef
$(eval $(call softmax_rate_test,softmax_rate_init,rate_init,409))
$(eval $(call softmax_rate_test,softmax_rate_continue,rate_continue,411))
$(eval $(call softmax_rate_test,softmax_rate_short,rate_short,412))
$(eval $(call softmax_rate_test,softmax_rate_vec,rate_vec,413))

# The same rings on the model alone, with every float64 check
TESTS += softmax_model_subnormal softmax_model
softmax_model_subnormal_KIND := pytest
softmax_model_subnormal_FILES := dv/tests/softmax/test_softmax_model.py
softmax_model_subnormal_DIR := dv/tests/softmax
softmax_model_subnormal_ENV := PYTEST_ADDOPTS='-k subnormal_band'
softmax_model_KIND := pytest
softmax_model_FILES := dv/tests/softmax/test_softmax_model.py
softmax_model_DIR := dv/tests/softmax
softmax_model_ENV := PYTEST_ADDOPTS='-k "not subnormal_band"'

# Row-scale cost against the placement of the statistics. The stated VEC
# writes up to 0x80100, so it needs the shipped 1 MiB scratchpad. The
# registered test runs the shipped build, which coverage leaves out with the
# other full-size tests, at the four placements where the sweep found the
# least and most cost with and without a residual add. make rowscale-sweep measures all 1,024
# placements of a 32 KiB span in 32 parts on the 4x2 array with the shipped
# scratchpad, which runs faster and gives the same cycles, because the array
# is idle.
ROWSCALE_SIZE := ROWS=4 COLS=2 BANKS=32 BANK_WORDS=1024
ROWSCALE_SIZE_ENV := NPU_ROWS=4 NPU_COLS=2 NPU_BANKS=32 NPU_BANK_WORDS=1024
ROWSCALE_PARTS := $(shell seq 0 31)
ROWSCALE_COMMA := ,

# Register one test: $1 test name, $2 placements, $3 time limit, $4 more environment,
# $5 sizes, $6 sizes for the testbench
define rowscale_test
$(call softmax_test,$1,place,416,0,test_rowscale_place,$5,$6 ROWSCALE_PLACES=$2 ROWSCALE_TABLE=$(abspath $(BUILD))/test/$1/costs.csv $4)
$1_TIMEOUT := $3
endef
$(eval $(call rowscale_test,softmax_rowscale_place,0x240$(ROWSCALE_COMMA)0x3dc0$(ROWSCALE_COMMA)0x4420$(ROWSCALE_COMMA)0x6a40,900,,,))

# Register the parts only for the sweep or a run of one part, so that make
# test leaves them out. Each part measures 32 placements and leaves the
# ranges to the sweep, which judges all of them.
ifneq ($(filter rowscale-sweep test-rowscale_part_%,$(MAKECMDGOALS)),)
$(foreach part,$(ROWSCALE_PARTS),$(eval $(call rowscale_test,rowscale_part_$(part),$(shell expr $(part) \* 32):32,4800,ROWSCALE_SWEEP=1,$(ROWSCALE_SIZE),$(ROWSCALE_SIZE_ENV))))
endif

.PHONY: rowscale-sweep
rowscale-sweep: $(addprefix test-run-,$(addprefix rowscale_part_,$(ROWSCALE_PARTS)))
	@$(PYTHON) dv/tests/softmax/rowscale_sweep.py --parts $(ROWSCALE_PARTS) --out $(BUILD)/test
