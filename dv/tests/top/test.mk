# Top-level tests of dv_npu_top

TOP_TEST_BINDS := dv/bind/common/common_bind.f dv/bind/spm/spm_bind.f dv/bind/dma/dma_bind.f \
  dv/bind/pe/pe_bind.f dv/bind/array/array_bind.f dv/bind/vq/vq_bind.f dv/bind/cmd/cmd_bind.f

# The scratchpad SRAM starts from random values, so that stores of bytes
# nothing has written carry known bits. The rest starts from X, which shows
# any flop that reset leaves unknown. The reset, random and one GEMM test
# start the whole top at random instead (TOP_RANDOM_ALL). The testbench sets
# the reset synchronizer before the first reset, because a synchronizer that
# starts at 0 gives the flops behind it no reset edge.
TOP_RANDOM_INIT := dv_ram_sp
TOP_RANDOM_ALL := dv_npu_top

# Verilator can only start every flop at random, so there every flop starts at 0
ifeq ($(SIM),verilator)
TOP_RANDOM_INIT :=
TOP_RANDOM_ALL :=
endif
TOP_TEST_FILES := rtl/top/top.f $(TOP_TEST_BINDS)

# Reduced build for tests whose behaviour does not depend on size
TOP_REDUCED := ROWS=4 COLS=2 BANKS=4 BANK_WORDS=256
TOP_REDUCED_ENV := NPU_ROWS=4 NPU_COLS=2 NPU_BANKS=4 NPU_BANK_WORDS=256

# Register one top test: $1 test name, $2 cocotb test, $3 seed, $4 TRAINING, $5 sizes, $6 sizes for the testbench
define top_test
TESTS += $1
$1_KIND := cocotb
$1_TOP := dv_npu_top
$1_FILES := $(TOP_TEST_FILES)
$1_MODULE := test_top
$1_DIR := dv/tests/top
$1_TESTCASE := \.$2$$$$
$1_PARAMS := TRAINING=$4 $5
$1_ENV := NPU_TRAINING=$4 $6
$1_SEED := $3
$1_RANDOM_INIT := $(TOP_RANDOM_INIT)
endef

# Reduced inference build
$(eval $(call top_test,top_registers,registers,101,0,$(TOP_REDUCED),$(TOP_REDUCED_ENV)))
$(eval $(call top_test,top_dma_round_trip,dma_round_trip,102,0,$(TOP_REDUCED),$(TOP_REDUCED_ENV)))
$(eval $(call top_test,top_semaphores,semaphores,103,0,$(TOP_REDUCED),$(TOP_REDUCED_ENV)))
$(eval $(call top_test,top_dma_errors,dma_errors,104,0,$(TOP_REDUCED),$(TOP_REDUCED_ENV)))
$(eval $(call top_test,top_ring_faults,ring_faults,105,0,$(TOP_REDUCED),$(TOP_REDUCED_ENV)))
$(eval $(call top_test,top_reset,reset_midtraffic,106,0,$(TOP_REDUCED),$(TOP_REDUCED_ENV)))
$(eval $(call top_test,top_hazards,footprint_hazards,107,0,$(TOP_REDUCED),$(TOP_REDUCED_ENV)))
$(eval $(call top_test,top_fetch_behind_wait,fetch_behind_wait,110,0,$(TOP_REDUCED),$(TOP_REDUCED_ENV)))
$(eval $(call top_test,top_gemm_mxint8,gemm_mxint8,108,0,$(TOP_REDUCED),$(TOP_REDUCED_ENV)))
$(eval $(call top_test,top_gemm_formats,gemm_formats,109,0,$(TOP_REDUCED),$(TOP_REDUCED_ENV)))
$(eval $(call top_test,top_gemm_rate,gemm_rate,111,0,$(TOP_REDUCED),$(TOP_REDUCED_ENV)))
top_reset_RANDOM_INIT := $(TOP_RANDOM_ALL)
top_reset_FILES := $(TOP_TEST_FILES) dv/bind/top/top_bind.f
top_gemm_mxint8_RANDOM_INIT := $(TOP_RANDOM_ALL)

# Reduced training build
$(eval $(call top_test,top_out_mem,gemm_out_mem,113,1,$(TOP_REDUCED),$(TOP_REDUCED_ENV)))

# Training features and format pairs, in test_top_training.py and test_top_pairs.py
define top_module_test
$(call top_test,$1,$2,$3,$4,$(TOP_REDUCED),$(TOP_REDUCED_ENV))
$1_MODULE := $5
endef
$(eval $(call top_module_test,top_transpose,transpose,121,1,test_top_training))
$(eval $(call top_module_test,top_backward_chain,backward_chain,122,1,test_top_training))
$(eval $(call top_module_test,top_conv_out_mem,conv_out_mem,123,1,test_top_training))
$(eval $(call top_module_test,top_conv_store_error,conv_store_error,124,1,test_top_training))
$(eval $(call top_module_test,top_bf16_conv,bf16_conv,129,1,test_top_training))
top_bf16_conv_TIMEOUT := 900
$(eval $(call top_module_test,top_training_rejects,training_rejects,125,0,test_top_training))
$(eval $(call top_module_test,top_pairs_fp8,pairs_fp8,126,1,test_top_pairs))
$(eval $(call top_module_test,top_pairs_fp6,pairs_fp6,127,1,test_top_pairs))
$(eval $(call top_module_test,top_pairs_fp4_int8_bf16,pairs_fp4_int8_bf16,128,1,test_top_pairs))
$(eval $(call top_module_test,top_overlap_inference,overlap_inference,131,0,test_top_overlap))
$(eval $(call top_module_test,top_overlap_conflicts,overlap_conflicts,132,0,test_top_overlap))
$(eval $(call top_module_test,top_overlap_training,overlap_training,133,1,test_top_overlap))
$(eval $(call top_module_test,top_overlap_training_conflicts,overlap_training_conflicts,134,1,test_top_overlap))
$(eval $(call top_module_test,top_overlap_store_latency,overlap_store_latency,135,1,test_top_overlap))
# Cover points of the test plan that the other tests leave unhit, in test_top_cover.py
$(eval $(call top_module_test,top_sem_priority,sem_priority,141,0,test_top_cover))
$(eval $(call top_module_test,top_dma_outstanding,dma_outstanding,142,0,test_top_cover))
$(eval $(call top_module_test,top_abort_in_flight,abort_in_flight,143,0,test_top_cover))
$(eval $(call top_module_test,top_dma_window_contention,dma_window_contention,144,0,test_top_cover))
$(eval $(call top_module_test,top_quant_tails,quant_tails,145,1,test_top_cover))
$(eval $(call top_module_test,top_fetch_errors,fetch_errors,146,0,test_top_cover))
$(eval $(call top_module_test,top_register_backpressure,register_backpressure,147,0,test_top_cover))
$(eval $(call top_module_test,top_abort_result_rows,abort_result_rows,148,1,test_top_cover))
# Legality boundaries, store retirement and store faults of the training features, in test_top_train2.py
$(eval $(call top_module_test,top_transpose_limits,transpose_limits,151,1,test_top_train2))
$(eval $(call top_module_test,top_conv_store_retire,conv_store_retire,152,1,test_top_train2))
$(eval $(call top_module_test,top_conv_store_faults,conv_store_faults,153,1,test_top_train2))
# Eight GEMMs to memory back to back, four of them waiting for B responses 3,000 cycles late
$(eval $(call top_module_test,top_retire_queue,retire_queue,154,1,test_top_train2))
# Random streams weighted towards the training features, with the semaphore monitor
$(eval $(call top_module_test,top_training_focus_1,training_focus,241,1,test_top_train2))
$(eval $(call top_module_test,top_training_focus_2,training_focus,242,1,test_top_train2))
top_training_focus_1_FILES := $(TOP_TEST_FILES) dv/bind/top/top_bind.f
top_training_focus_2_FILES := $(TOP_TEST_FILES) dv/bind/top/top_bind.f
top_training_focus_1_RANDOM_INIT := $(TOP_RANDOM_ALL)
top_training_focus_2_RANDOM_INIT := $(TOP_RANDOM_ALL)
top_training_focus_1_TIMEOUT := 900
top_training_focus_2_TIMEOUT := 1200
$(foreach test,inference conflicts training training_conflicts store_latency,$(eval top_overlap_$(test)_TIMEOUT := 900))
top_transpose_TIMEOUT := 900

# Target 4, as panels, as equal tiles and with a 2:4 B, and DMA loads beside
# a streaming MXFP8 GEMM, at the shipped size. Under cocotb each runs for 20 to 35
# minutes in up to 5 GB, so make test runs them in the SV testbench under the
# same names (dv/tests/perf) and make perf-cocotb-<test> runs them here.
define top_cocotb_perf
$(call top_test,cocotb_$1,$2,$3,0,,)
TESTS := $$(filter-out cocotb_$1,$$(TESTS))
TOP_COCOTB_PERF += $1
cocotb_$1_MODULE := $4
cocotb_$1_TIMEOUT := 3600
endef
TOP_COCOTB_PERF :=
$(eval $(call top_cocotb_perf,top_perf,perf_mxfp8,112,test_top))
$(eval $(call top_cocotb_perf,top_dma_under_gemm,dma_under_gemm,114,test_top_perf))
$(eval $(call top_cocotb_perf,top_perf_tiled,perf_tiled,116,test_top_perf))
$(eval $(call top_cocotb_perf,top_perf_sparse,perf_sparse,117,test_top))

.PHONY: $(addprefix perf-cocotb-,$(TOP_COCOTB_PERF))
$(addprefix perf-cocotb-,$(TOP_COCOTB_PERF)): perf-cocotb-%:
	@$(call sim_test,cocotb_$*)

# A stream of 4 KiB loads through the DMA queue, with a scratchpad that holds
# all of them. The 32 banks of the softmax rate tests let both share one
# coverage model.
$(eval $(call top_test,top_dma_stream,dma_stream,115,0,ROWS=4 COLS=2 BANKS=32 BANK_WORDS=512,NPU_ROWS=4 NPU_COLS=2 NPU_BANKS=32 NPU_BANK_WORDS=512))
top_dma_stream_MODULE := test_top_perf

# Random job streams with the semaphore monitor: $1 test name, $2 seed, $3 TRAINING, $4 sizes, $5 testbench environment
define top_random_test
$(call top_test,$1,random_jobs,$2,$3,$4,$5)
$1_MODULE := test_top_random
$1_FILES := $(TOP_TEST_FILES) dv/bind/top/top_bind.f
$1_RANDOM_INIT := $(TOP_RANDOM_ALL)
endef
$(eval $(call top_random_test,top_random_inference_1,201,0,$(TOP_REDUCED),$(TOP_REDUCED_ENV)))
$(eval $(call top_random_test,top_random_inference_2,202,0,$(TOP_REDUCED),$(TOP_REDUCED_ENV)))
$(eval $(call top_random_test,top_random_training_1,211,1,$(TOP_REDUCED),$(TOP_REDUCED_ENV)))
$(eval $(call top_random_test,top_random_training_2,212,1,$(TOP_REDUCED),$(TOP_REDUCED_ENV)))
top_random_training_1_ENV += NPU_RANDOM_TRANSPOSE=1 NPU_RANDOM_CONV_OUT_MEM=1
top_random_training_2_ENV += NPU_RANDOM_TRANSPOSE=1 NPU_RANDOM_CONV_OUT_MEM=1

# One seed at the shipped size, with fewer jobs to keep it short
$(eval $(call top_random_test,top_random_shipped,221,0,,NPU_RANDOM_ROUNDS=2 NPU_RANDOM_JOBS=8))
top_random_shipped_TIMEOUT := 1200

# Resets at random phases, under traffic, with accesses in the first cycle after each
define top_reset_test
$(call top_test,$1,reset_sequences,$2,$3,$(TOP_REDUCED),$(TOP_REDUCED_ENV))
$1_MODULE := test_top_reset
$1_FILES := $(TOP_TEST_FILES) dv/bind/top/top_bind.f
$1_RANDOM_INIT := $(TOP_RANDOM_ALL)
endef
$(eval $(call top_reset_test,top_reset_inference,301,0))
$(eval $(call top_reset_test,top_reset_training,302,1))

# Resets of 1 to 4 cycles at three phases with R beats and B responses outstanding, every handshake signal sampled in reset
define top_reset_ready_test
$(call top_reset_test,$1,$2,$3)
$1_TESTCASE := \.reset_ready_sweep$$$$
endef
$(eval $(call top_reset_ready_test,top_reset_ready_inference,303,0))
$(eval $(call top_reset_ready_test,top_reset_ready_training,304,1))

# DMA-heavy job streams with semaphores against the array and the VQ: $1 test name, $2 seed
define top_dma2_test
$(call top_test,$1,dma_jobs,$2,0,$(TOP_REDUCED),$(TOP_REDUCED_ENV))
$1_MODULE := test_top_dma2
$1_FILES := $(TOP_TEST_FILES) dv/bind/top/top_bind.f
$1_TIMEOUT := 600
endef
$(eval $(call top_dma2_test,top_dma2_1,231))
$(eval $(call top_dma2_test,top_dma2_2,232))

# Errors of a DMA load and of a DMA store swept across the offer of the next DMA descriptor
$(eval $(call top_module_test,top_dma_error_take,dma_error_take,161,0,test_top_dma_error_take))
top_dma_error_take_TIMEOUT := 1200

# Errors swept cycle by cycle against each other, register clears, the watchdog and the end of a job
$(eval $(call top_module_test,top_error_engine_races,engine_races,171,0,test_top_error_races))
$(eval $(call top_module_test,top_error_clear_races,clear_races,172,0,test_top_error_races))
$(eval $(call top_module_test,top_error_watchdog_races,watchdog_races,173,0,test_top_error_races))
$(eval $(call top_module_test,top_error_store_races,store_races,174,1,test_top_error_races))
$(eval $(call top_module_test,top_error_fetch_races,fetch_races,175,0,test_top_error_races))
$(eval $(call top_module_test,top_error_retire_races,retire_races,176,0,test_top_error_races))
top_error_store_races_TIMEOUT := 900

# Result store errors swept across the next array take, its first row, the
# failing descriptor's last row and the retire queue, in five parts that run
# side by side. Each part runs every fifth window of the sweep.
$(foreach part,0 1 2 3 4,$(eval $(call top_module_test,top_store_error_sweep_$(part),store_error_sweep,162,1,test_top_store_error_sweep)) \
  $(eval top_store_error_sweep_$(part)_ENV += NPU_SWEEP_PART=$(part) NPU_SWEEP_PARTS=5))
$(foreach part,0 1 2 3 4,$(eval top_store_error_sweep_$(part)_TIMEOUT := 2400))

# Retirement of a GEMM whose result store fails, against the error's B
# handshake and against the same job without the error
$(eval $(call top_module_test,top_store_fault_timing,store_fault_timing,163,1,test_top_store_error_sweep))

# Aborts swept across VQ takes, writes and retirements, VQ shapes at their
# edges, and traps, in test_top_vq_races.py. The abort sweep of each build
# runs in two parts side by side, one for each of its two subjects.
$(foreach part,0 1,$(eval $(call top_module_test,top_vq_abort_inference_$(part),vq_abort_sweep,181,0,test_top_vq_races)) \
  $(eval $(call top_module_test,top_vq_abort_training_$(part),vq_abort_sweep,182,1,test_top_vq_races)) \
  $(eval top_vq_abort_inference_$(part)_ENV += NPU_SWEEP_PART=$(part) NPU_SWEEP_PARTS=2) \
  $(eval top_vq_abort_training_$(part)_ENV += NPU_SWEEP_PART=$(part) NPU_SWEEP_PARTS=2))
$(foreach part,0 1,$(eval top_vq_abort_inference_$(part)_TIMEOUT := 1800) $(eval top_vq_abort_training_$(part)_TIMEOUT := 1800))
$(eval $(call top_module_test,top_vq_edges,vq_edges,183,1,test_top_vq_races))
$(eval $(call top_module_test,top_vq_trap_inference,vq_trap_sweep,184,0,test_top_vq_races))
$(eval $(call top_module_test,top_vq_trap_training,vq_trap_sweep,185,1,test_top_vq_races))
# The largest VEC row and column-axis QUANT that the 16-bit counts allow, in a scratchpad of 256 KiB
$(eval $(call top_test,top_vq_largest,vq_largest,186,1,ROWS=4 COLS=2 BANKS=8 BANK_WORDS=1024,NPU_ROWS=4 NPU_COLS=2 NPU_BANKS=8 NPU_BANK_WORDS=1024))
top_vq_largest_MODULE := test_top_vq_races
top_vq_largest_TIMEOUT := 1200
# A read error swept across the factor reads of a VEC row scale, alpha and recip
$(eval $(call top_module_test,top_rowscale_abort,rowscale_abort_sweep,188,0,test_top_rowscale_abort))
top_rowscale_abort_TIMEOUT := 2400

# Register port corners and doorbell races, in test_top_register_races.py
$(eval $(call top_module_test,top_register_channels,register_channels,181,0,test_top_register_races))
$(eval $(call top_module_test,top_register_strobes_live,register_strobes_live,182,0,test_top_register_races))
$(eval $(call top_module_test,top_doorbell_steps,doorbell_steps,183,0,test_top_register_races))
$(eval $(call top_module_test,top_doorbell_tail_race,doorbell_tail_race,184,0,test_top_register_races))
$(eval $(call top_module_test,top_doorbell_stop_start,doorbell_stop_start,185,0,test_top_register_races))
$(eval $(call top_module_test,top_doorbell_enable_race,doorbell_enable_race,186,0,test_top_register_races))
$(eval $(call top_module_test,top_doorbell_stop_fetch,doorbell_stop_fetch,187,0,test_top_register_races))

# Column-axis QUANTs beside a GEMM on the same banks, so that both tile buffers fill
$(eval $(call top_module_test,top_quant_col_full,quant_col_full,191,1,test_top_quant_col_full))

# CONVs with more than 32 output channels, dense and 2:4 sparse, against the model and onnxruntime, in test_top_conv_wide.py
$(eval $(call top_module_test,top_conv_wide_inference,conv_wide,311,0,test_top_conv_wide))
$(eval $(call top_module_test,top_conv_wide_training,conv_wide,312,1,test_top_conv_wide))
top_conv_wide_inference_TIMEOUT := 1500
top_conv_wide_training_TIMEOUT := 1500
# The 8x8x128 E4M3 CONV with 64 output channels at the shipped size
$(eval $(call top_test,top_conv_wide_shipped,conv_wide_shipped,313,0,,))
top_conv_wide_shipped_MODULE := test_top_conv_wide
top_conv_wide_shipped_TIMEOUT := 1500

# Scale words shared by taps, rows and descriptors, short tiles beside DMA traffic, in test_top_scale_words.py
$(eval $(call top_module_test,top_scale_rewrite,scale_rewrite,321,0,test_top_scale_words))
$(eval $(call top_module_test,top_scale_layouts,scale_layouts,322,0,test_top_scale_words))
$(eval $(call top_module_test,top_scale_abort,scale_abort,323,0,test_top_scale_words))
$(eval $(call top_module_test,top_short_tiles_inference,short_tiles,324,0,test_top_scale_words))
$(eval $(call top_module_test,top_short_tiles_training,short_tiles,325,1,test_top_scale_words))
top_scale_layouts_TIMEOUT := 900

# Step fields switching at every descriptor and tile, back to back, in test_top_step_switch.py
$(eval $(call top_module_test,top_step_switch_inference,step_switch,331,0,test_top_step_switch))
$(eval $(call top_module_test,top_step_switch_training,step_switch,332,1,test_top_step_switch))
$(eval $(call top_test,top_step_switch_shipped,step_switch_shipped,333,1,,))
top_step_switch_shipped_MODULE := test_top_step_switch
top_step_switch_shipped_TIMEOUT := 900
