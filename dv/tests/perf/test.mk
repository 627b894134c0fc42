# Target 4 at shipped size in an SV testbench

# perf_job.py builds the jobs of top_perf and top_perf_tiled with their own
# layout code and seeds, and checks the dump against the model. The memory
# plusargs match the cocotb tests' memory settings: 200-cycle reads, 10% R
# stalls, ready bursts in any order, no write latency.
PERF_OUT = $(BUILD)/perf
PERF_SEED ?= 112
PERF_TILED_SEED ?= 116
PERF_TIMEOUT ?= 3600
PERF_FILES = $(foreach f,rtl/top/top.f $(TOP_TEST_BINDS),-f $f) \
  dv/tests/gate/dv_gate_axi_mem.sv dv/tests/gate/dv_gate_job_tb.sv
PERF_PLUSARGS := +early_reset=1 +read_latency=200 +write_latency=0 +r_stall=10 +other_stall=0 +queue_depth=4096 +in_order=0
perf_job = env PYTHONPATH=$(CURDIR)/dv:$(CURDIR)/dv/tests/gate:$(CURDIR)/dv/tests/top \
  $(PYTHON) dv/tests/perf/perf_job.py $1 --job $2 --out $3 --seed $4

# Prepare, simulate and check one job: $1 target, $2 job, $3 seed
define perf_run
rm -rf $(PERF_OUT)/$2 && mkdir -p $(PERF_OUT)/$2 && \
$(call perf_job,prepare,$2,$(PERF_OUT)/$2,$3) && \
$(call sv_top_sim,$1,dv_gate_job_tb,$(PERF_FILES) $(PERF_PLUSARGS) +mem=$(PERF_OUT)/$2/mem.hex \
  +regs=$(PERF_OUT)/$2/regs.txt +dump=$(PERF_OUT)/$2/dump.txt,$3,$(PERF_OUT)/$2,$(TOP_RANDOM_INIT),$(PERF_TIMEOUT)) && \
$(call perf_job,check,$2,$(PERF_OUT)/$2,$3)
endef

.PHONY: perf-sv perf-sv-tiled

perf-sv:
	@$(call perf_run,perf-sv,panel,$(PERF_SEED))

perf-sv-tiled:
	@$(call perf_run,perf-sv-tiled,tiled,$(PERF_TILED_SEED))
