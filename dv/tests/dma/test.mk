# DMA and AXI mux tests

dma_TOPS := dv_dma dv_axi_mux

DMA_TEST_FILES := rtl/common/common.f rtl/dma/dma.f dv/bind/common/common_bind.f dv/bind/dma/dma_bind.f dv/tests/dma/dv_dma_tb.sv

TESTS += dma_smoke
dma_smoke_KIND := cocotb
dma_smoke_TOP := dv_dma_tb
dma_smoke_FILES := $(DMA_TEST_FILES)
dma_smoke_MODULE := test_dma
dma_smoke_DIR := dv/tests/dma
dma_smoke_TESTCASE := smoke
dma_smoke_SEED := 1

TESTS += dma_align
dma_align_KIND := cocotb
dma_align_TOP := dv_dma_tb
dma_align_FILES := $(DMA_TEST_FILES)
dma_align_MODULE := test_dma
dma_align_DIR := dv/tests/dma
dma_align_TESTCASE := align_sweep
dma_align_SEED := 2

TESTS += dma_shapes
dma_shapes_KIND := cocotb
dma_shapes_TOP := dv_dma_tb
dma_shapes_FILES := $(DMA_TEST_FILES)
dma_shapes_MODULE := test_dma
dma_shapes_DIR := dv/tests/dma
dma_shapes_TESTCASE := shapes_3d
dma_shapes_SEED := 3

TESTS += dma_backpressure
dma_backpressure_KIND := cocotb
dma_backpressure_TOP := dv_dma_tb
dma_backpressure_FILES := $(DMA_TEST_FILES)
dma_backpressure_MODULE := test_dma
dma_backpressure_DIR := dv/tests/dma
dma_backpressure_TESTCASE := backpressure
dma_backpressure_SEED := 4

TESTS += dma_rates
dma_rates_KIND := cocotb
dma_rates_TOP := dv_dma_tb
dma_rates_FILES := $(DMA_TEST_FILES)
dma_rates_MODULE := test_dma
dma_rates_DIR := dv/tests/dma
dma_rates_TESTCASE := rates
dma_rates_SEED := 5

TESTS += dma_errors
dma_errors_KIND := cocotb
dma_errors_TOP := dv_dma_tb
dma_errors_FILES := $(DMA_TEST_FILES)
dma_errors_MODULE := test_dma
dma_errors_DIR := dv/tests/dma
dma_errors_TESTCASE := errors
dma_errors_SEED := 6

TESTS += dma_abort
dma_abort_KIND := cocotb
dma_abort_TOP := dv_dma_tb
dma_abort_FILES := $(DMA_TEST_FILES)
dma_abort_MODULE := test_dma
dma_abort_DIR := dv/tests/dma
dma_abort_TESTCASE := abort_midflight
dma_abort_SEED := 7

TESTS += dma_reset
dma_reset_KIND := cocotb
dma_reset_TOP := dv_dma_tb
dma_reset_FILES := $(DMA_TEST_FILES)
dma_reset_MODULE := test_dma
dma_reset_DIR := dv/tests/dma
dma_reset_TESTCASE := reset_midtraffic
dma_reset_SEED := 8
dma_reset_RANDOM_INIT := dv_dma_tb

TESTS += dma_walk
dma_walk_KIND := cocotb
dma_walk_TOP := dv_dma_tb
dma_walk_FILES := $(DMA_TEST_FILES)
dma_walk_MODULE := test_dma
dma_walk_DIR := dv/tests/dma
dma_walk_TESTCASE := walk_sizes
dma_walk_SEED := 9

# Abort at every cycle of a descriptor's start
TESTS += dma_abort_states
dma_abort_states_KIND := cocotb
dma_abort_states_TOP := dv_dma_tb
dma_abort_states_FILES := $(DMA_TEST_FILES)
dma_abort_states_MODULE := test_dma_abort_states
dma_abort_states_DIR := dv/tests/dma
dma_abort_states_SEED := 31

# Abort swept cycle by cycle across a 3D strided descriptor's walk
TESTS += dma_abort_walk
dma_abort_walk_KIND := cocotb
dma_abort_walk_TOP := dv_dma_tb
dma_abort_walk_FILES := $(DMA_TEST_FILES)
dma_abort_walk_MODULE := test_dma_stress
dma_abort_walk_DIR := dv/tests/dma
dma_abort_walk_TESTCASE := \.abort_walk$$
dma_abort_walk_SEED := 41

# Random streams with up to 8 descriptors in flight, errors and aborts: $1 test name, $2 seed.
# Around 90 s each alone, more on a loaded machine
define dma_stress_test
TESTS += $1
$1_KIND := cocotb
$1_TOP := dv_dma_tb
$1_FILES := $(DMA_TEST_FILES)
$1_MODULE := test_dma_stress
$1_DIR := dv/tests/dma
$1_TESTCASE := \.stress$$$$
$1_SEED := $2
$1_TIMEOUT := 600
endef
$(eval $(call dma_stress_test,dma_stress_1,51))
$(eval $(call dma_stress_test,dma_stress_2,52))
$(eval $(call dma_stress_test,dma_stress_3,53))
$(eval $(call dma_stress_test,dma_stress_4,54))

# Read beats in flight against fixed latencies that fall and rise
TESTS += dma_read_cap
dma_read_cap_KIND := cocotb
dma_read_cap_TOP := dv_dma_tb
dma_read_cap_FILES := $(DMA_TEST_FILES)
dma_read_cap_MODULE := test_dma_stress
dma_read_cap_DIR := dv/tests/dma
dma_read_cap_TESTCASE := \.read_cap$$
dma_read_cap_SEED := 42

# Load rates with a read latency drawn per burst
TESTS += dma_latency_spread
dma_latency_spread_KIND := cocotb
dma_latency_spread_TOP := dv_dma_tb
dma_latency_spread_FILES := $(DMA_TEST_FILES)
dma_latency_spread_MODULE := test_dma_latency
dma_latency_spread_DIR := dv/tests/dma
dma_latency_spread_SEED := 43

# Round trips past the trip timer's range
TESTS += dma_long_trip
dma_long_trip_KIND := cocotb
dma_long_trip_TOP := dv_dma_tb
dma_long_trip_FILES := $(DMA_TEST_FILES)
dma_long_trip_MODULE := test_dma_corners
dma_long_trip_DIR := dv/tests/dma
dma_long_trip_TESTCASE := \.long_trip$$
dma_long_trip_SEED := 44

# A descriptor offered at every cycle around a read error
TESTS += dma_error_take
dma_error_take_KIND := cocotb
dma_error_take_TOP := dv_dma_tb
dma_error_take_FILES := $(DMA_TEST_FILES)
dma_error_take_MODULE := test_dma_corners
dma_error_take_DIR := dv/tests/dma
dma_error_take_TESTCASE := \.error_meets_take$$
dma_error_take_SEED := 45
