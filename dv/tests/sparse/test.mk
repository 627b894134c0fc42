# Sparse GEMM and CONV tests of dv_npu_top

SPARSE_BINDS := dv/bind/common/common_bind.f dv/bind/spm/spm_bind.f dv/bind/dma/dma_bind.f \
  dv/bind/pe/pe_bind.f dv/bind/array/array_bind.f dv/bind/vq/vq_bind.f dv/bind/cmd/cmd_bind.f

# Start the SRAM macros from random values and every other flop from X, as the top tests do, and the
# whole top from random values in the random streams
SPARSE_RANDOM_INIT := dv_ram_sp
SPARSE_RANDOM_ALL := dv_npu_top
ifeq ($(SIM),verilator)
SPARSE_RANDOM_INIT :=
SPARSE_RANDOM_ALL :=
endif

SPARSE_REDUCED := ROWS=4 COLS=2 BANKS=4 BANK_WORDS=256
SPARSE_REDUCED_ENV := NPU_ROWS=4 NPU_COLS=2 NPU_BANKS=4 NPU_BANK_WORDS=256

# Register one test: $1 test name, $2 cocotb test, $3 seed, $4 TRAINING
define sparse_test
TESTS += $1
$1_KIND := cocotb
$1_TOP := dv_npu_top
$1_FILES := rtl/top/top.f $(SPARSE_BINDS)
$1_MODULE := test_sparse
$1_DIR := dv/tests/sparse
$1_TESTCASE := \.$2$$$$
$1_PARAMS := TRAINING=$4 $(SPARSE_REDUCED)
$1_ENV := NPU_TRAINING=$4 $(SPARSE_REDUCED_ENV)
$1_SEED := $3
$1_RANDOM_INIT := $(SPARSE_RANDOM_INIT)
endef

# Every format pair against float64 and target 2, K of 70 and 1,000, an acc=load split
$(eval $(call sparse_test,sparse_pairs_fp8,pairs_fp8,601,0))
$(eval $(call sparse_test,sparse_pairs_rest,pairs_rest,602,0))

# Sparse against dense on the decompressed B, specials, equal indices
$(eval $(call sparse_test,sparse_dense_equal,dense_sparse,603,0))

# Sparse CONV against onnxruntime and the dense CONV
$(eval $(call sparse_test,sparse_conv,conv,604,0))

# Dense and sparse GEMM, sparse CONV and DWCONV back to back under four memory timings
$(eval $(call sparse_test,sparse_modes_timing,modes_timing,605,0))

# Illegal fields in both builds, an abort by a read error, index ranges ordered by a semaphore and by footprints
$(eval $(call sparse_test,sparse_rejects,rejects,606,0))
$(eval $(call sparse_test,sparse_rejects_training,rejects,607,1))
$(eval $(call sparse_test,sparse_abort,abort,608,0))
$(eval $(call sparse_test,sparse_index_reload,index_reload,609,0))
$(eval $(call sparse_test,sparse_index_footprints,index_footprints,610,0))

# Random job streams with sparse GEMM and CONV tasks added
define sparse_random_test
$(call sparse_test,$1,random_jobs,$2,$3)
$1_MODULE := test_top_random
$1_DIR := dv/tests/top
$1_FILES := rtl/top/top.f $(SPARSE_BINDS) dv/bind/top/top_bind.f
$1_ENV += NPU_RANDOM_SPARSE=1
$1_RANDOM_INIT := $(SPARSE_RANDOM_ALL)
endef
$(eval $(call sparse_random_test,sparse_random_inference,611,0))
$(eval $(call sparse_random_test,sparse_random_training,612,1))
sparse_random_training_ENV += NPU_RANDOM_TRANSPOSE=1 NPU_RANDOM_CONV_OUT_MEM=1

# The same rings on the model alone, with every float64 and onnxruntime check, and the random streams
TESTS += sparse_model
sparse_model_KIND := pytest
sparse_model_FILES := dv/tests/sparse/test_sparse_model.py
sparse_model_DIR := dv/tests/sparse
