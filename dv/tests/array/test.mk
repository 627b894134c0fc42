# Array engine tests

# The array instantiates the PE
array_DEPS := pe

array_FILES := rtl/common/common.f rtl/pe/pe.f rtl/array/array.f dv/bind/common/common_bind.f \
  $(wildcard dv/bind/pe/pe_bind.f) dv/bind/array/array_bind.f dv/tests/array/dv_array_tb.sv

# One cocotb test case per registered test: $1 name, $2 test case, $3 seed
define array_test
TESTS += $1
$1_KIND := cocotb
$1_TOP := dv_array_tb
$1_FILES := $(array_FILES)
$1_MODULE := test_dv_array
$1_DIR := dv/tests/array
$1_TESTCASE := $2
$1_SEED := $3
endef

# One part of a test split to run side by side: $1 name, $2 test case, $3
# seed, $4 part, $5 parts. The test case shares its work out by PART and PARTS.
define array_part
$(call array_test,$1_$4,$2,$3)
$1_$4_ENV := PART=$4 PARTS=$5
endef

$(eval $(call array_test,array_gemm_mxint8,gemm_mxint8,11))
$(eval $(call array_test,array_gemm_formats,gemm_formats,12))
$(eval $(call array_test,array_scale_rewrite,scale_rewrite,46))
$(eval $(call array_test,array_k_tail,gemm_k_tail_e2m1_e5m2,13))
$(eval $(call array_test,array_contention,gemm_contention,19))
$(eval $(call array_test,array_drain_order,drain_port_order,37))
$(eval $(call array_test,array_rate,gemm_rate,14))
array_rate_TIMEOUT := 900
$(foreach part,1 2,$(eval $(call array_part,array_tile_sweep,gemm_tile_sweep,15,$(part),2)) \
  $(eval array_tile_sweep_$(part)_TIMEOUT := 900))
$(eval $(call array_test,array_conv,conv_im2col,20))
$(eval $(call array_test,array_dwconv,dwconv,21))
$(eval $(call array_test,array_conv_wide,conv_wide_cout,40))
$(eval $(call array_test,array_conv_rate,conv_rate,22))
# Joined reads of the testbench's bank model
TESTS += array_bank_model
array_bank_model_KIND := pytest
array_bank_model_FILES := dv/tests/array/bank_model_tests.py
array_bank_model_DIR := dv/tests/array
array_bank_model_TIMEOUT := 120

$(eval $(call array_test,array_conv_bank_rate,conv_bank_rate,40))
array_conv_bank_rate_TIMEOUT := 900
$(eval $(call array_test,array_abort,abort_mid_gemm,16))
$(eval $(call array_test,array_reset,reset_mid_gemm,17))

# BF16 needs the training build
$(eval $(call array_test,array_bf16,gemm_bf16,23))
array_bf16_PARAMS := TRAINING=1
$(eval $(call array_test,array_out_mem,gemm_out_mem,24))
array_out_mem_PARAMS := TRAINING=1
$(eval $(call array_test,array_out_mem_overlap,out_mem_overlap,34))
array_out_mem_overlap_PARAMS := TRAINING=1

# The same engine at 4 by 2 PEs
$(eval $(call array_test,array_small,gemm_mxint8|gemm_formats|gemm_k_tail_e2m1_e5m2|conv_im2col|dwconv|abort_mid_gemm|reset_mid_gemm|drain_port_order,18))
array_small_PARAMS := ROWS=4 COLS=2
array_small_TIMEOUT := 900
$(eval $(call array_test,array_conv_wide_small,conv_wide_cout,41))
array_conv_wide_small_PARAMS := ROWS=4 COLS=2

# The start fill of a job from an idle array under scratchpad stalls
$(eval $(call array_test,array_start_fill,start_fill,39))
array_start_fill_PARAMS := ROWS=4 COLS=2

# Transposed BF16 operands and convolution results to memory
$(eval $(call array_test,array_transpose,gemm_transpose,25))
array_transpose_PARAMS := TRAINING=1
array_transpose_TIMEOUT := 900
$(eval $(call array_test,array_transpose_rate,transpose_rate,26))
array_transpose_rate_PARAMS := TRAINING=1
array_transpose_rate_TIMEOUT := 6000
$(eval $(call array_test,array_conv_out_mem,conv_out_mem,27))
array_conv_out_mem_PARAMS := TRAINING=1
array_conv_out_mem_TIMEOUT := 900
$(eval $(call array_test,array_transpose_small,gemm_transpose|gemm_out_mem|conv_out_mem|gemm_bf16|abort_mid_transpose|bf16_im2col|bf16_depthwise,28))
array_transpose_small_PARAMS := ROWS=4 COLS=2 TRAINING=1
array_transpose_small_TIMEOUT := 900
$(eval $(call array_test,array_abort_transpose,abort_mid_transpose,29))
array_abort_transpose_PARAMS := TRAINING=1
array_abort_transpose_TIMEOUT := 900

# Abort at every cycle of a command's start, at the reduced size
$(eval $(call array_test,array_abort_states,abort_states,33))
array_abort_states_MODULE := test_array_abort_states
array_abort_states_PARAMS := ROWS=4 COLS=2
$(eval $(call array_test,array_conv_bf16,bf16_im2col,30))
array_conv_bf16_PARAMS := TRAINING=1
array_conv_bf16_TIMEOUT := 900
$(eval $(call array_test,array_dwconv_bf16,bf16_depthwise,31))
array_dwconv_bf16_PARAMS := TRAINING=1
array_dwconv_bf16_TIMEOUT := 900

# Result stores at long write latencies: rate, a full retire queue, the
# sequence number stall and a store error far from the descriptor's end
$(foreach part,1 2 3,$(eval $(call array_part,array_out_mem_rate,out_mem_rate,35,$(part),3)) \
  $(eval array_out_mem_rate_$(part)_MODULE := test_array_writer) \
  $(eval array_out_mem_rate_$(part)_PARAMS := TRAINING=1))
array_out_mem_rate_1_TIMEOUT := 2400
array_out_mem_rate_2_TIMEOUT := 1800
array_out_mem_rate_3_TIMEOUT := 600
$(eval $(call array_test,array_out_mem_writer,out_mem_retire_full|out_mem_retire_partial|sequence_stall|long_store_error,36))
array_out_mem_writer_MODULE := test_array_writer
array_out_mem_writer_PARAMS := ROWS=4 COLS=2 TRAINING=1
array_out_mem_writer_TIMEOUT := 900

# Sparse GEMM and CONV: the K-steps at the grid boundary against the
# compressed layout, and the results against the model's dense result
$(eval $(call array_test,array_sparse_streams,sparse_gemm_streams|sparse_conv_streams|sparse_rate|sparse_abort,37))
array_sparse_streams_MODULE := test_array_sparse
array_sparse_streams_TIMEOUT := 900
$(eval $(call array_test,array_sparse_small,sparse_gemm_streams|sparse_conv_streams|sparse_abort,38))
array_sparse_small_MODULE := test_array_sparse
array_sparse_small_PARAMS := ROWS=4 COLS=2
array_sparse_small_TIMEOUT := 900
$(eval $(call array_test,array_sparse_conv_wide,sparse_conv_wide_cout,42))
array_sparse_conv_wide_MODULE := test_array_sparse
$(eval $(call array_test,array_sparse_conv_wide_small,sparse_conv_wide_cout,43))
array_sparse_conv_wide_small_MODULE := test_array_sparse
array_sparse_conv_wide_small_PARAMS := ROWS=4 COLS=2

# Sparse rates of M = N = 64 against the 32-bank model with the reload and
# drain ports in the banks, E4M3 and MXINT8 apart
$(eval $(call array_test,array_sparse_rate,sparse_bank_rate,39))
array_sparse_rate_MODULE := test_array_sparse
array_sparse_rate_TIMEOUT := 3600
$(eval $(call array_test,array_sparse_rate_mxint8,mxint8_bank_rate,39))
array_sparse_rate_mxint8_MODULE := test_array_sparse
array_sparse_rate_mxint8_TIMEOUT := 2400

# Sparse against dense 3x3 CONV with C = 128 and packed input scales, 32 banks
$(eval $(call array_test,array_sparse_conv_speedup,sparse_conv_speedup,41))
array_sparse_conv_speedup_MODULE := test_array_sparse
array_sparse_conv_speedup_TIMEOUT := 5400

# Short tiles behind a held-back reload and drain, at the reduced size and
# at 16 by 8, and scale words that lanes must read afresh per descriptor
$(eval $(call array_test,array_pileup_small,pileup_gemm|pileup_dwconv|pileup_abort,44))
array_pileup_small_MODULE := test_array_pileup
array_pileup_small_PARAMS := ROWS=4 COLS=2 TRAINING=1
array_pileup_small_TIMEOUT := 900
$(eval $(call array_test,array_pileup,pileup_gemm|pileup_abort,45))
array_pileup_MODULE := test_array_pileup
array_pileup_PARAMS := TRAINING=1
array_pileup_TIMEOUT := 1500
$(eval $(call array_test,array_pileup_dwconv,pileup_dwconv,48))
array_pileup_dwconv_MODULE := test_array_pileup
array_pileup_dwconv_PARAMS := TRAINING=1
array_pileup_dwconv_TIMEOUT := 900
$(eval $(call array_test,array_scale_reuse,scale_reuse|conv_scale_straddle|scale_alias,46))
array_scale_reuse_MODULE := test_array_pileup
array_scale_reuse_TIMEOUT := 1500
$(eval $(call array_test,array_scale_reuse_small,scale_reuse|conv_scale_straddle|scale_alias,47))
array_scale_reuse_small_MODULE := test_array_pileup
array_scale_reuse_small_PARAMS := ROWS=4 COLS=2
array_scale_reuse_small_TIMEOUT := 900
