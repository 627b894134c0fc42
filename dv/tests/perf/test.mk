# Shipped-size rate tests in an SV testbench

# Under cocotb these tests run for 20 to 35 minutes, because the simulator
# leaves its compiled mode once Python starts, so make test runs them in the
# netlist job testbench with a rate probe bound into the top. perf_job.py
# lays out each ring with the code of the cocotb tests (make perf-cocotb-<test>
# runs those), and checks the dump and the probe's events against the model
# and the targets. The testbench runs it before and after the simulation, so
# that the simulator's exit code carries the result. The rates are judged only
# once every data check has passed, and each missed figure is written to
# rate_misses.txt, which the testbench reports as a RATE MISS error.
PERF_FILES = rtl/top/top.f $(TOP_TEST_BINDS) dv/tests/perf/dv_perf_probe.sv dv/tests/perf/perf_bind.sv \
  dv/tests/gate/dv_gate_axi_mem.sv dv/tests/gate/dv_gate_job_tb.sv
perf_job = env PYTHONPATH=$(CURDIR)/dv:$(CURDIR)/dv/tests/gate:$(CURDIR)/dv/tests/top \
  $(PYTHON) dv/tests/perf/perf_job.py $1 --job $2 --out $3 --seed $4

# Memory settings of the cocotb tests: 200-cycle reads with 10% R stalls and
# ready bursts in any order for target 4, 400-cycle reads in order for the
# loads beside a GEMM, and no write latency
PERF_TARGET4_MEMORY := +read_latency=200 +write_latency=0 +r_stall=10 +other_stall=0 +queue_depth=4096 +in_order=0
PERF_UNDER_GEMM_MEMORY := +read_latency=400 +write_latency=0 +r_stall=0 +other_stall=0 +queue_depth=4096 +in_order=1

# Register one rate test: $1 test name, $2 job, $3 seed, $4 memory plusargs
define perf_test
TESTS += $1
$1_KIND := sv
$1_TOP := dv_gate_job_tb
$1_FILES = $$(PERF_FILES)
$1_SEED := $3
$1_RANDOM_INIT = $$(TOP_RANDOM_INIT)
$1_TIMEOUT := 1800
$1_PLUSARGS = +early_reset=1 $4 +mem=$$(call test_out,$1)/mem.hex +regs=$$(call test_out,$1)/regs.txt \
  +dump=$$(call test_out,$1)/dump.txt +activity=$$(call test_out,$1)/activity.txt +marks=$$(call test_out,$1)/marks.txt \
  +rate_misses=$$(call test_out,$1)/rate_misses.txt \
  '+prepare=$$(call perf_job,prepare,$2,$$(call test_out,$1),$3)' '+check=$$(call perf_job,check,$2,$$(call test_out,$1),$3)'
endef

$(eval $(call perf_test,top_perf,panel,112,$(PERF_TARGET4_MEMORY)))
$(eval $(call perf_test,top_perf_tiled,tiled,116,$(PERF_TARGET4_MEMORY)))
$(eval $(call perf_test,top_perf_sparse,sparse,117,$(PERF_TARGET4_MEMORY)))
$(eval $(call perf_test,top_dma_under_gemm,under_gemm,114,$(PERF_UNDER_GEMM_MEMORY)))

# CONV and DWCONV with packed input scales, alone in a job with their operands loaded first and every AXI
# response after 20 cycles. A busy figure below the Array section's is a rate miss, as above.
PERF_CONV_MEMORY := +read_latency=20 +write_latency=20 +r_stall=0 +other_stall=0 +queue_depth=4096 +in_order=1
$(eval $(call perf_test,top_conv_rate_packed,conv_packed,118,$(PERF_CONV_MEMORY)))
$(eval $(call perf_test,top_dwconv7_rate_packed,dwconv7_packed,119,$(PERF_CONV_MEMORY)))
$(eval $(call perf_test,top_dwconv3_rate_packed,dwconv3_packed,120,$(PERF_CONV_MEMORY)))
# The same CONV with a whole scratchpad word of input scales a pixel (ifm_scale_pitch 32), its unused bytes random
$(eval $(call perf_test,top_conv_rate_scale_word,conv_scale_word,130,$(PERF_CONV_MEMORY)))

.PHONY: perf-sv perf-sv-tiled

perf-sv: test-top_perf

perf-sv-tiled: test-top_perf_tiled
