# Reference model self-tests and the accuracy targets

TESTS += model
model_KIND := pytest
model_FILES := dv/tests/model
model_DIR := dv/tests/model
model_TIMEOUT := 900

MODEL_OUT := $(BUILD)/model

.PHONY: model-report

model-report:
	@mkdir -p $(MODEL_OUT)
	@PYTHONDONTWRITEBYTECODE=1 $(PYTHON) dv/tests/model/report.py | tee $(MODEL_OUT)/report.txt

# SOFTMAX results below the normal range against the absolute limit
TESTS += model_softmax_subnormal
model_softmax_subnormal_KIND := pytest
model_softmax_subnormal_FILES := dv/tests/model/softmax_subnormal.py
model_softmax_subnormal_DIR := dv/tests/model
model_softmax_subnormal_TIMEOUT := 300

# Sparse GEMM and CONV: layouts, arithmetic, legality and the accuracy targets
TESTS += model_sparse
model_sparse_KIND := pytest
model_sparse_FILES := dv/tests/model/sparse_tests.py
model_sparse_DIR := dv/tests/model
model_sparse_TIMEOUT := 900
