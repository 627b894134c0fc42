# VQ engine tests

VQ_TEST_FILES := rtl/common/common.f rtl/vq/vq.f dv/bind/common/common_bind.f \
  dv/bind/vq/vq_bind.f dv/tests/vq/dv_vq_tb.sv

define vq_test
TESTS += vq_$1
vq_$1_KIND := cocotb
vq_$1_TOP := dv_vq_tb
vq_$1_FILES := $(VQ_TEST_FILES)
vq_$1_MODULE := test_vq
vq_$1_DIR := dv/tests/vq
vq_$1_TESTCASE := $1
vq_$1_SEED := $2
endef

$(eval $(call vq_test,quant_formats,11))
$(eval $(call vq_test,quant_stream,12))
$(eval $(call vq_test,vec_ops,21))
$(eval $(call vq_test,vec_stream,24))
$(eval $(call vq_test,vec_trap,22))
$(eval $(call vq_test,vec_gelu_accuracy,23))
$(eval $(call vq_test,mixed_stream,31))
$(eval $(call vq_test,abort_and_reset,41))
$(eval $(call vq_test,rate,61))
$(eval $(call vq_test,softmax_fp32,81))
$(eval $(call vq_test,softmax_chain,82))
$(eval $(call vq_test,softmax_mx,83))
$(eval $(call vq_test,softmax_specials,84))
$(eval $(call vq_test,softmax_stream,85))
$(eval $(call vq_test,softmax_abort,86))
$(eval $(call vq_test,softmax_throughput,87))
# Four SOFTMAXes of up to 256 rows of 256 scores, each checked against the model
vq_softmax_throughput_TIMEOUT := 900

# Training build
define vq_training_test
$(eval $(call vq_test,$1,$2))
vq_$1_PARAMS := TRAINING=1
vq_$1_ENV := VQ_TRAINING=1
endef

$(eval $(call vq_training_test,quant_stochastic,51))
$(eval $(call vq_training_test,quant_column_axis,52))
$(eval $(call vq_training_test,quant_column_stochastic,53))
$(eval $(call vq_training_test,tiny_stochastic,54))
$(eval $(call vq_training_test,column_throughput,62))
$(eval $(call vq_training_test,softmax_stochastic,88))

# Stream, mixed and abort tests again in the training build, where they add column-axis QUANTs
define vq_training_rerun
TESTS += vq_$1_training
vq_$1_training_KIND := cocotb
vq_$1_training_TOP := dv_vq_tb
vq_$1_training_FILES := $(VQ_TEST_FILES)
vq_$1_training_MODULE := test_vq
vq_$1_training_DIR := dv/tests/vq
vq_$1_training_TESTCASE := $1
vq_$1_training_SEED := $2
vq_$1_training_PARAMS := TRAINING=1
vq_$1_training_ENV := VQ_TRAINING=1
endef

$(eval $(call vq_training_rerun,quant_stream,13))
$(eval $(call vq_training_rerun,mixed_stream,32))
$(eval $(call vq_training_rerun,abort_and_reset,42))
$(eval $(call vq_training_rerun,softmax_stream,89))

# Abort at every cycle of a descriptor's start, in both builds
TESTS += vq_abort_states vq_abort_states_training
vq_abort_states_KIND := cocotb
vq_abort_states_TOP := dv_vq_tb
vq_abort_states_FILES := $(VQ_TEST_FILES)
vq_abort_states_MODULE := test_vq_abort_states
vq_abort_states_DIR := dv/tests/vq
vq_abort_states_SEED := 71
vq_abort_states_training_KIND := cocotb
vq_abort_states_training_TOP := dv_vq_tb
vq_abort_states_training_FILES := $(VQ_TEST_FILES)
vq_abort_states_training_MODULE := test_vq_abort_states
vq_abort_states_training_DIR := dv/tests/vq
vq_abort_states_training_SEED := 72
vq_abort_states_training_PARAMS := TRAINING=1
vq_abort_states_training_ENV := VQ_TRAINING=1

# VEC row scale
$(eval $(call vq_test,rowscale_ops,25))
$(eval $(call vq_test,rowscale_stream,26))
$(eval $(call vq_test,rowscale_throughput,63))
# Attention chain of SOFTMAXes and row-scaled VECs that read their statistics
$(eval $(call vq_test,softmax_rowscale,90))
