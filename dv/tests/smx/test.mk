# Softmax unit tests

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
