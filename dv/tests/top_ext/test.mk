# More top-level tests of dv_npu_top, in dv/tests/top/test_top_ext.py

TOP_EXT_BINDS := dv/bind/common/common_bind.f dv/bind/spm/spm_bind.f dv/bind/dma/dma_bind.f \
  dv/bind/pe/pe_bind.f dv/bind/array/array_bind.f dv/bind/vq/vq_bind.f dv/bind/cmd/cmd_bind.f

# Start the SRAM macros from random values and every other flop from X, as
# the tests in dv/tests/top do
TOP_EXT_RANDOM_INIT := dv_ram_sp
ifeq ($(SIM),verilator)
TOP_EXT_RANDOM_INIT :=
endif

TOP_EXT_REDUCED := ROWS=4 COLS=2 BANKS=4 BANK_WORDS=256
TOP_EXT_REDUCED_ENV := NPU_ROWS=4 NPU_COLS=2 NPU_BANKS=4 NPU_BANK_WORDS=256

# Register one test: $1 test name, $2 cocotb test, $3 seed, $4 TRAINING
define top_ext_test
TESTS += $1
$1_KIND := cocotb
$1_TOP := dv_npu_top
$1_FILES := rtl/top/top.f $(TOP_EXT_BINDS)
$1_MODULE := test_top_ext
$1_DIR := dv/tests/top
$1_TESTCASE := \.$2$$$$
$1_PARAMS := TRAINING=$4 $(TOP_EXT_REDUCED)
$1_ENV := NPU_TRAINING=$4 $(TOP_EXT_REDUCED_ENV)
$1_SEED := $3
$1_RANDOM_INIT := $(TOP_EXT_RANDOM_INIT)
endef

# Reduced inference build
$(eval $(call top_ext_test,top_conv,conv,201,0))
$(eval $(call top_ext_test,top_dwconv,dwconv,202,0))
top_dwconv_TIMEOUT := 900
$(eval $(call top_ext_test,top_vec,vec,203,0))
$(eval $(call top_ext_test,top_inference_rejects,inference_rejects,205,0))
$(eval $(call top_ext_test,top_watchdog_semaphores,watchdog_semaphores,206,0))
$(eval $(call top_ext_test,top_corners,corners,207,0))

# Reduced training build
$(eval $(call top_ext_test,top_training,training,204,1))
$(eval $(call top_ext_test,top_conv_out_kind,conv_out_kind,208,1))

# Shipped size, training build: one GEMM per element width and one CONV, in dv/tests/top/test_top_pairs.py
define top_shipped_test
TESTS += top_$1
top_$1_KIND := cocotb
top_$1_TOP := dv_npu_top
top_$1_FILES := rtl/top/top.f $(TOP_EXT_BINDS)
top_$1_MODULE := test_top_pairs
top_$1_DIR := dv/tests/top
top_$1_TESTCASE := \.$1$$$$
top_$1_PARAMS := TRAINING=1
top_$1_ENV := NPU_TRAINING=1
top_$1_SEED := $2
top_$1_RANDOM_INIT := $(TOP_EXT_RANDOM_INIT)
endef
$(eval $(call top_shipped_test,shipped_8bit,261))
$(eval $(call top_shipped_test,shipped_6bit,262))
$(eval $(call top_shipped_test,shipped_4bit,263))
$(eval $(call top_shipped_test,shipped_bf16,264))
$(eval $(call top_shipped_test,shipped_conv,265))
$(eval $(call top_shipped_test,transpose_rate,266))
top_shipped_bf16_TIMEOUT := 900
top_transpose_rate_MODULE := test_top_training
top_transpose_rate_TIMEOUT := 600
