# Command processor and register block tests

cmd_TOPS := dv_cmd dv_regs

CMD_TEST_FILES := rtl/common/common.f rtl/cmd/cmd.f dv/bind/common/common_bind.f dv/bind/cmd/cmd_bind.f \
  dv/tests/cmd/dv_cmd_tb.sv

TESTS += cmd_basic
cmd_basic_KIND := cocotb
cmd_basic_TOP := dv_cmd_tb
cmd_basic_FILES := $(CMD_TEST_FILES)
cmd_basic_MODULE := test_cmd
cmd_basic_DIR := dv/tests/cmd
cmd_basic_TESTCASE := \.cmd_basic$$
cmd_basic_SEED := 1
cmd_basic_RANDOM_INIT := dv_cmd_tb

TESTS += cmd_fetch_random_tail
cmd_fetch_random_tail_KIND := cocotb
cmd_fetch_random_tail_TOP := dv_cmd_tb
cmd_fetch_random_tail_FILES := $(CMD_TEST_FILES)
cmd_fetch_random_tail_MODULE := test_cmd
cmd_fetch_random_tail_DIR := dv/tests/cmd
cmd_fetch_random_tail_TESTCASE := \.cmd_fetch_random_tail$$
cmd_fetch_random_tail_SEED := 2
cmd_fetch_random_tail_RANDOM_INIT := dv_cmd_tb

TESTS += cmd_sem_multi
cmd_sem_multi_KIND := cocotb
cmd_sem_multi_TOP := dv_cmd_tb
cmd_sem_multi_FILES := $(CMD_TEST_FILES)
cmd_sem_multi_MODULE := test_cmd
cmd_sem_multi_DIR := dv/tests/cmd
cmd_sem_multi_TESTCASE := \.cmd_sem_multi$$
cmd_sem_multi_SEED := 3

TESTS += cmd_footprint
cmd_footprint_KIND := cocotb
cmd_footprint_TOP := dv_cmd_tb
cmd_footprint_FILES := $(CMD_TEST_FILES)
cmd_footprint_MODULE := test_cmd
cmd_footprint_DIR := dv/tests/cmd
cmd_footprint_TESTCASE := \.cmd_footprint$$
cmd_footprint_SEED := 4

TESTS += cmd_mem_footprint
cmd_mem_footprint_KIND := cocotb
cmd_mem_footprint_TOP := dv_cmd_tb
cmd_mem_footprint_FILES := $(CMD_TEST_FILES)
cmd_mem_footprint_MODULE := test_cmd
cmd_mem_footprint_DIR := dv/tests/cmd
cmd_mem_footprint_TESTCASE := \.cmd_mem_footprint$$
cmd_mem_footprint_SEED := 20

TESTS += cmd_dma_overlap
cmd_dma_overlap_KIND := cocotb
cmd_dma_overlap_TOP := dv_cmd_tb
cmd_dma_overlap_FILES := $(CMD_TEST_FILES)
cmd_dma_overlap_MODULE := test_cmd
cmd_dma_overlap_DIR := dv/tests/cmd
cmd_dma_overlap_TESTCASE := \.cmd_dma_overlap$$
cmd_dma_overlap_SEED := 5

TESTS += cmd_abort_illegal
cmd_abort_illegal_KIND := cocotb
cmd_abort_illegal_TOP := dv_cmd_tb
cmd_abort_illegal_FILES := $(CMD_TEST_FILES)
cmd_abort_illegal_MODULE := test_cmd
cmd_abort_illegal_DIR := dv/tests/cmd
cmd_abort_illegal_TESTCASE := \.cmd_abort_illegal$$
cmd_abort_illegal_SEED := 6

TESTS += cmd_abort_engine_error
cmd_abort_engine_error_KIND := cocotb
cmd_abort_engine_error_TOP := dv_cmd_tb
cmd_abort_engine_error_FILES := $(CMD_TEST_FILES)
cmd_abort_engine_error_MODULE := test_cmd
cmd_abort_engine_error_DIR := dv/tests/cmd
cmd_abort_engine_error_TESTCASE := \.cmd_abort_engine_error$$
cmd_abort_engine_error_SEED := 7
cmd_abort_engine_error_RANDOM_INIT := dv_cmd_tb

TESTS += cmd_abort_tail_late
cmd_abort_tail_late_KIND := cocotb
cmd_abort_tail_late_TOP := dv_cmd_tb
cmd_abort_tail_late_FILES := $(CMD_TEST_FILES)
cmd_abort_tail_late_MODULE := test_cmd
cmd_abort_tail_late_DIR := dv/tests/cmd
cmd_abort_tail_late_TESTCASE := \.cmd_abort_tail_late$$
cmd_abort_tail_late_SEED := 8

TESTS += cmd_abort_length0
cmd_abort_length0_KIND := cocotb
cmd_abort_length0_TOP := dv_cmd_tb
cmd_abort_length0_FILES := $(CMD_TEST_FILES)
cmd_abort_length0_MODULE := test_cmd
cmd_abort_length0_DIR := dv/tests/cmd
cmd_abort_length0_TESTCASE := \.cmd_abort_length0$$
cmd_abort_length0_SEED := 9

TESTS += cmd_abort_no_signal
cmd_abort_no_signal_KIND := cocotb
cmd_abort_no_signal_TOP := dv_cmd_tb
cmd_abort_no_signal_FILES := $(CMD_TEST_FILES)
cmd_abort_no_signal_MODULE := test_cmd
cmd_abort_no_signal_DIR := dv/tests/cmd
cmd_abort_no_signal_TESTCASE := \.cmd_abort_no_signal$$
cmd_abort_no_signal_SEED := 10

TESTS += cmd_fetch_error_restart
cmd_fetch_error_restart_KIND := cocotb
cmd_fetch_error_restart_TOP := dv_cmd_tb
cmd_fetch_error_restart_FILES := $(CMD_TEST_FILES)
cmd_fetch_error_restart_MODULE := test_cmd
cmd_fetch_error_restart_DIR := dv/tests/cmd
cmd_fetch_error_restart_TESTCASE := \.cmd_fetch_error_restart$$
cmd_fetch_error_restart_SEED := 11

TESTS += cmd_record_error
cmd_record_error_KIND := cocotb
cmd_record_error_TOP := dv_cmd_tb
cmd_record_error_FILES := $(CMD_TEST_FILES)
cmd_record_error_MODULE := test_cmd
cmd_record_error_DIR := dv/tests/cmd
cmd_record_error_TESTCASE := \.cmd_record_error$$
cmd_record_error_SEED := 12

TESTS += cmd_watchdog
cmd_watchdog_KIND := cocotb
cmd_watchdog_TOP := dv_cmd_tb
cmd_watchdog_FILES := $(CMD_TEST_FILES)
cmd_watchdog_MODULE := test_cmd
cmd_watchdog_DIR := dv/tests/cmd
cmd_watchdog_TESTCASE := \.cmd_watchdog$$
cmd_watchdog_SEED := 13

TESTS += cmd_sem_overflow
cmd_sem_overflow_KIND := cocotb
cmd_sem_overflow_TOP := dv_cmd_tb
cmd_sem_overflow_FILES := $(CMD_TEST_FILES)
cmd_sem_overflow_MODULE := test_cmd
cmd_sem_overflow_DIR := dv/tests/cmd
cmd_sem_overflow_TESTCASE := \.cmd_sem_overflow$$
cmd_sem_overflow_SEED := 14

TESTS += cmd_reset_mid_traffic
cmd_reset_mid_traffic_KIND := cocotb
cmd_reset_mid_traffic_TOP := dv_cmd_tb
cmd_reset_mid_traffic_FILES := $(CMD_TEST_FILES)
cmd_reset_mid_traffic_MODULE := test_cmd
cmd_reset_mid_traffic_DIR := dv/tests/cmd
cmd_reset_mid_traffic_TESTCASE := \.cmd_reset_mid_traffic$$
cmd_reset_mid_traffic_SEED := 15
cmd_reset_mid_traffic_RANDOM_INIT := dv_cmd_tb

TESTS += cmd_fetch_reserve
cmd_fetch_reserve_KIND := cocotb
cmd_fetch_reserve_TOP := dv_cmd_tb
cmd_fetch_reserve_FILES := $(CMD_TEST_FILES)
cmd_fetch_reserve_MODULE := test_cmd
cmd_fetch_reserve_DIR := dv/tests/cmd
cmd_fetch_reserve_TESTCASE := \.cmd_fetch_reserve$$
cmd_fetch_reserve_SEED := 16

TESTS += cmd_regs_header
cmd_regs_header_KIND := cocotb
cmd_regs_header_TOP := dv_cmd_tb
cmd_regs_header_FILES := $(CMD_TEST_FILES)
cmd_regs_header_MODULE := test_cmd_regs
cmd_regs_header_DIR := dv/tests/cmd
cmd_regs_header_TESTCASE := \.cmd_regs_header$$
cmd_regs_header_SEED := 17

TESTS += cmd_halt_cases
cmd_halt_cases_KIND := cocotb
cmd_halt_cases_TOP := dv_cmd_tb
cmd_halt_cases_FILES := $(CMD_TEST_FILES)
cmd_halt_cases_MODULE := test_cmd
cmd_halt_cases_DIR := dv/tests/cmd
cmd_halt_cases_TESTCASE := \.cmd_halt_cases$$
cmd_halt_cases_SEED := 18

TESTS += cmd_flags_and_formats
cmd_flags_and_formats_KIND := cocotb
cmd_flags_and_formats_TOP := dv_cmd_tb
cmd_flags_and_formats_FILES := $(CMD_TEST_FILES)
cmd_flags_and_formats_MODULE := test_cmd
cmd_flags_and_formats_DIR := dv/tests/cmd
cmd_flags_and_formats_TESTCASE := \.cmd_flags_and_formats$$
cmd_flags_and_formats_SEED := 19

TESTS += cmd_ring_base_restart
cmd_ring_base_restart_KIND := cocotb
cmd_ring_base_restart_TOP := dv_cmd_tb
cmd_ring_base_restart_FILES := $(CMD_TEST_FILES)
cmd_ring_base_restart_MODULE := test_cmd
cmd_ring_base_restart_DIR := dv/tests/cmd
cmd_ring_base_restart_TESTCASE := \.cmd_ring_base_restart$$
cmd_ring_base_restart_SEED := 21

TESTS += cmd_head_restart
cmd_head_restart_KIND := cocotb
cmd_head_restart_TOP := dv_cmd_tb
cmd_head_restart_FILES := $(CMD_TEST_FILES)
cmd_head_restart_MODULE := test_cmd
cmd_head_restart_DIR := dv/tests/cmd
cmd_head_restart_TESTCASE := \.cmd_head_restart$$
cmd_head_restart_SEED := 25

TESTS += cmd_trans_conv_store
cmd_trans_conv_store_KIND := cocotb
cmd_trans_conv_store_TOP := dv_cmd_tb
cmd_trans_conv_store_FILES := $(CMD_TEST_FILES)
cmd_trans_conv_store_MODULE := test_cmd
cmd_trans_conv_store_DIR := dv/tests/cmd
cmd_trans_conv_store_TESTCASE := \.cmd_trans_conv_store$$
cmd_trans_conv_store_SEED := 22

TESTS += cmd_trans_conv_store_training
cmd_trans_conv_store_training_KIND := cocotb
cmd_trans_conv_store_training_TOP := dv_cmd_tb
cmd_trans_conv_store_training_FILES := $(CMD_TEST_FILES)
cmd_trans_conv_store_training_MODULE := test_cmd
cmd_trans_conv_store_training_DIR := dv/tests/cmd
cmd_trans_conv_store_training_TESTCASE := \.cmd_trans_conv_store$$
cmd_trans_conv_store_training_PARAMS := TRAINING=1
cmd_trans_conv_store_training_SEED := 23

TESTS += cmd_latency
cmd_latency_KIND := cocotb
cmd_latency_TOP := dv_cmd_tb
cmd_latency_FILES := $(CMD_TEST_FILES)
cmd_latency_MODULE := test_cmd
cmd_latency_DIR := dv/tests/cmd
cmd_latency_TESTCASE := \.cmd_latency$$
cmd_latency_SEED := 24

TESTS += cmd_conv_bounds
cmd_conv_bounds_KIND := cocotb
cmd_conv_bounds_TOP := dv_cmd_tb
cmd_conv_bounds_FILES := $(CMD_TEST_FILES)
cmd_conv_bounds_MODULE := test_cmd
cmd_conv_bounds_DIR := dv/tests/cmd
cmd_conv_bounds_TESTCASE := \.cmd_conv_bounds$$
cmd_conv_bounds_SEED := 26

TESTS += cmd_conv_bounds_training
cmd_conv_bounds_training_KIND := cocotb
cmd_conv_bounds_training_TOP := dv_cmd_tb
cmd_conv_bounds_training_FILES := $(CMD_TEST_FILES)
cmd_conv_bounds_training_MODULE := test_cmd
cmd_conv_bounds_training_DIR := dv/tests/cmd
cmd_conv_bounds_training_TESTCASE := \.cmd_conv_bounds$$
cmd_conv_bounds_training_PARAMS := TRAINING=1
cmd_conv_bounds_training_SEED := 27

TESTS += cmd_conv_bounds_random
cmd_conv_bounds_random_KIND := cocotb
cmd_conv_bounds_random_TOP := dv_cmd_tb
cmd_conv_bounds_random_FILES := $(CMD_TEST_FILES)
cmd_conv_bounds_random_MODULE := test_cmd
cmd_conv_bounds_random_DIR := dv/tests/cmd
cmd_conv_bounds_random_TESTCASE := \.cmd_conv_bounds_random$$
cmd_conv_bounds_random_SEED := 28

TESTS += cmd_conv_bounds_random_training
cmd_conv_bounds_random_training_KIND := cocotb
cmd_conv_bounds_random_training_TOP := dv_cmd_tb
cmd_conv_bounds_random_training_FILES := $(CMD_TEST_FILES)
cmd_conv_bounds_random_training_MODULE := test_cmd
cmd_conv_bounds_random_training_DIR := dv/tests/cmd
cmd_conv_bounds_random_training_TESTCASE := \.cmd_conv_bounds_random$$
cmd_conv_bounds_random_training_PARAMS := TRAINING=1
cmd_conv_bounds_random_training_SEED := 29

TESTS += cmd_conv_footprint
cmd_conv_footprint_KIND := cocotb
cmd_conv_footprint_TOP := dv_cmd_tb
cmd_conv_footprint_FILES := $(CMD_TEST_FILES)
cmd_conv_footprint_MODULE := test_cmd
cmd_conv_footprint_DIR := dv/tests/cmd
cmd_conv_footprint_TESTCASE := \.cmd_conv_footprint$$
cmd_conv_footprint_SEED := 30

# Every command processor and register test in one run, for the mutant rows
TESTS += cmd_all
cmd_all_KIND := cocotb
cmd_all_TOP := dv_cmd_tb
cmd_all_FILES := $(CMD_TEST_FILES)
cmd_all_MODULE := test_cmd,test_cmd_regs,test_cmd_sparse
cmd_all_DIR := dv/tests/cmd
cmd_all_SEED := 100

TESTS += cmd_softmax_decode
cmd_softmax_decode_KIND := cocotb
cmd_softmax_decode_TOP := dv_cmd_tb
cmd_softmax_decode_FILES := $(CMD_TEST_FILES)
cmd_softmax_decode_MODULE := test_cmd
cmd_softmax_decode_DIR := dv/tests/cmd
cmd_softmax_decode_TESTCASE := \.cmd_softmax_decode$$
cmd_softmax_decode_SEED := 31

TESTS += cmd_softmax_decode_training
cmd_softmax_decode_training_KIND := cocotb
cmd_softmax_decode_training_TOP := dv_cmd_tb
cmd_softmax_decode_training_FILES := $(CMD_TEST_FILES)
cmd_softmax_decode_training_MODULE := test_cmd
cmd_softmax_decode_training_DIR := dv/tests/cmd
cmd_softmax_decode_training_TESTCASE := \.cmd_softmax_decode$$
cmd_softmax_decode_training_PARAMS := TRAINING=1
cmd_softmax_decode_training_SEED := 32

TESTS += cmd_softmax_footprint
cmd_softmax_footprint_KIND := cocotb
cmd_softmax_footprint_TOP := dv_cmd_tb
cmd_softmax_footprint_FILES := $(CMD_TEST_FILES)
cmd_softmax_footprint_MODULE := test_cmd
cmd_softmax_footprint_DIR := dv/tests/cmd
cmd_softmax_footprint_TESTCASE := \.cmd_softmax_footprint$$
cmd_softmax_footprint_SEED := 33

TESTS += cmd_sparse_decode
cmd_sparse_decode_KIND := cocotb
cmd_sparse_decode_TOP := dv_cmd_tb
cmd_sparse_decode_FILES := $(CMD_TEST_FILES)
cmd_sparse_decode_MODULE := test_cmd_sparse
cmd_sparse_decode_DIR := dv/tests/cmd
cmd_sparse_decode_TESTCASE := \.cmd_sparse_decode$$
cmd_sparse_decode_SEED := 34

TESTS += cmd_sparse_decode_training
cmd_sparse_decode_training_KIND := cocotb
cmd_sparse_decode_training_TOP := dv_cmd_tb
cmd_sparse_decode_training_FILES := $(CMD_TEST_FILES)
cmd_sparse_decode_training_MODULE := test_cmd_sparse
cmd_sparse_decode_training_DIR := dv/tests/cmd
cmd_sparse_decode_training_TESTCASE := \.cmd_sparse_decode$$
cmd_sparse_decode_training_PARAMS := TRAINING=1
cmd_sparse_decode_training_SEED := 35

TESTS += cmd_sparse_footprint
cmd_sparse_footprint_KIND := cocotb
cmd_sparse_footprint_TOP := dv_cmd_tb
cmd_sparse_footprint_FILES := $(CMD_TEST_FILES)
cmd_sparse_footprint_MODULE := test_cmd_sparse
cmd_sparse_footprint_DIR := dv/tests/cmd
cmd_sparse_footprint_TESTCASE := \.cmd_sparse_footprint$$
cmd_sparse_footprint_SEED := 36

TESTS += cmd_sparse_random
cmd_sparse_random_KIND := cocotb
cmd_sparse_random_TOP := dv_cmd_tb
cmd_sparse_random_FILES := $(CMD_TEST_FILES)
cmd_sparse_random_MODULE := test_cmd_sparse_random
cmd_sparse_random_DIR := dv/tests/cmd
cmd_sparse_random_TESTCASE := \.cmd_sparse_random$$
cmd_sparse_random_SEED := 37

TESTS += cmd_sparse_random_training
cmd_sparse_random_training_KIND := cocotb
cmd_sparse_random_training_TOP := dv_cmd_tb
cmd_sparse_random_training_FILES := $(CMD_TEST_FILES)
cmd_sparse_random_training_MODULE := test_cmd_sparse_random
cmd_sparse_random_training_DIR := dv/tests/cmd
cmd_sparse_random_training_TESTCASE := \.cmd_sparse_random$$
cmd_sparse_random_training_PARAMS := TRAINING=1
cmd_sparse_random_training_SEED := 38
