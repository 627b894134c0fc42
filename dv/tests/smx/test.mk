# Softmax stage tests

SMX_PATH_FILES := rtl/common/common.f rtl/vq/vq.f dv/bind/vq/vq_bind.f dv/tests/smx/dv_smx_path_tb.sv

# Element path: scale constant, scores, powers, chunk pairs and outputs
define smx_path_test
TESTS += smx_path_$1
smx_path_$1_KIND := cocotb
smx_path_$1_TOP := dv_smx_path_tb
smx_path_$1_FILES := $(SMX_PATH_FILES)
smx_path_$1_MODULE := test_smx_path
smx_path_$1_DIR := dv/tests/smx
smx_path_$1_TESTCASE := smx_path_$1
smx_path_$1_SEED := $2
endef

$(eval $(call smx_path_test,const,101))
$(eval $(call smx_path_test,random,102))
$(eval $(call smx_path_test,range,103))
$(eval $(call smx_path_test,specials,104))
$(eval $(call smx_path_test,scale,105))
$(eval $(call smx_path_test,integer_max,106))
$(eval $(call smx_path_test,underflow,107))
$(eval $(call smx_path_test,recip,108))
$(eval $(call smx_path_test,ties,109))
$(eval $(call smx_path_test,stall,110))
$(eval $(call smx_path_test,reset,111))

# Row path: the blocks are linted and elaborated as tops of their own until
# the engine instantiates them
vq_TOPS := $(or $(vq_TOPS),dv_vq) dv_smx_partials dv_smx_rowend

SMX_ROWS_FILES := rtl/common/common.f rtl/vq/vq.f dv/bind/vq/vq_bind.f

TESTS += smx_rows_ref
smx_rows_ref_KIND := pytest
smx_rows_ref_FILES := dv/tests/smx/test_smx_rows_ref.py
smx_rows_ref_DIR := dv/tests/smx

# $1 test, $2 top, $3 module, $4 cocotb test, $5 seed
define smx_rows_test
TESTS += smx_rows_$1
smx_rows_$1_KIND := cocotb
smx_rows_$1_TOP := $2
smx_rows_$1_FILES := $(SMX_ROWS_FILES)
smx_rows_$1_MODULE := $3
smx_rows_$1_DIR := dv/tests/smx
smx_rows_$1_TESTCASE := $4
smx_rows_$1_PARAMS := TAG_W=8
smx_rows_$1_SEED := $5
endef

$(eval $(call smx_rows_test,merge_directed,dv_smx_merge,test_smx_merge,merge_directed,101))
$(eval $(call smx_rows_test,merge_random,dv_smx_merge,test_smx_merge,merge_random,102))
$(eval $(call smx_rows_test,recip_special,dv_smx_recip,test_smx_recip,recip_special,111))
$(eval $(call smx_rows_test,recip_random,dv_smx_recip,test_smx_recip,recip_random,112))
$(eval $(call smx_rows_test,recip_ties,dv_smx_recip,test_smx_recip,recip_ties,113))
$(eval $(call smx_rows_test,partials_rows,dv_smx_partials,test_smx_partials,partials_rows,121))
$(eval $(call smx_rows_test,partials_full_rate,dv_smx_partials,test_smx_partials,partials_full_rate,122))
$(eval $(call smx_rows_test,rowend_directed,dv_smx_rowend,test_smx_rowend,rowend_directed,131))
$(eval $(call smx_rows_test,rowend_random,dv_smx_rowend,test_smx_rowend,rowend_random,132))

# Every significand through the reciprocal, judged by the rounding condition
TESTS += smx_rows_recip_sweep
smx_rows_recip_sweep_KIND := sv
smx_rows_recip_sweep_TOP := dv_smx_recip_sweep_tb
smx_rows_recip_sweep_FILES := $(SMX_ROWS_FILES) dv/tests/smx/dv_smx_recip_sweep_tb.sv
smx_rows_recip_sweep_SEED := 114

# Random start state of the row path flops
smx_rows_partials_full_rate_RANDOM_INIT := dv_smx_partials
smx_rows_rowend_random_RANDOM_INIT := dv_smx_rowend
