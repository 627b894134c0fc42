# Davit-NPU build

SHELL := /bin/bash
.DEFAULT_GOAL := help
.SUFFIXES:

BUILD := build
JOBS ?= $(shell nproc)
# Name the interpreter that python3 starts, found once and passed to every
# sub-make, because a version manager's python3 on PATH is a script that costs
# more CPU time than the test runner itself at each of several hundred calls
ifndef PYTHON
export PYTHON := $(or $(shell python3 -c 'import sys; print(sys.executable)' 2> /dev/null),python3)
endif

# Simulator and synthesis command lines
include tools/sim.mk
include tools/elab.mk

# Top and shipped builds
TOP := dv_npu_top
BUILDS := inference training
inference_PARAMS := TRAINING=0
training_PARAMS := TRAINING=1
TOP_SOURCE := $(shell grep -rlE --include='*.sv' --include='*.v' '^\s*module\s+$(TOP)\b' rtl 2>/dev/null)

# Units are the folders rtl/<unit>/ that hold rtl/<unit>/<unit>.f
UNITS := $(sort $(foreach d,$(wildcard rtl/*/),$(if $(wildcard $(d)$(notdir $(d:/=)).f),$(notdir $(d:/=)))))

# Folders with sources but no file list, which no check would see
LOOSE_FOLDERS := $(sort $(foreach d,$(wildcard rtl/*/),$(if $(wildcard $(d)$(notdir $(d:/=)).f),,$(if $(wildcard $(d)*.sv $(d)*.v),$(d)))))

# Unit tops and dependencies; a unit's top is dv_<unit> unless named here
common_TOPS := dv_fifo dv_rr_arb dv_rst_sync
array_DEPS := pe

unit_tops = $(or $($1_TOPS),dv_$1)
unit_lists = rtl/common/common.f $(foreach d,$($1_DEPS),rtl/$d/$d.f) $(if $(filter common,$1),,rtl/$1/$1.f)

# The unit that holds the top is checked through the shipped builds. Its
# file list is taken alone if it nests the others with -f, else every
# unit's list is read.
TOP_UNIT := $(if $(TOP_SOURCE),$(word 2,$(subst /, ,$(firstword $(TOP_SOURCE)))))
TOP_UNIT_LIST := $(if $(TOP_UNIT),rtl/$(TOP_UNIT)/$(TOP_UNIT).f)
TOP_NESTED := $(if $(TOP_UNIT_LIST),$(shell grep -lE '^\s*-[fF]\s' $(TOP_UNIT_LIST) 2>/dev/null))
TOP_LISTS = $(or $(TOP_NESTED),rtl/common/common.f $(foreach u,$(filter-out common,$(UNITS)),rtl/$u/$u.f))
CHECKED_UNITS := $(filter-out $(TOP_UNIT),$(UNITS))
CHECKED_BUILDS := $(if $(TOP_SOURCE),$(BUILDS))

.PHONY: help all lint elab test mutants clean

help:
	@echo "Targets:"
	@echo "  lint             Verilator and slang on the shipped builds and every unit"
	@echo "  lint-<unit>      lint one unit ($(UNITS))"
	@echo "  elab             synthesis elaboration checks on the shipped builds and every unit"
	@echo "  elab-<unit>      elaboration check of one unit"
	@echo "  test             every registered test ($(words $(TESTS)) registered)"
	@echo "  test-<name>      one test; SIM=verilator runs it under Verilator"
	@echo "  mutants          the enabled rows of dv/mutants/table.csv"
	@echo "  coverage         every simulated test under Verilator, with line, branch and cover point figures"
	@echo "  formal           the scratchpad arbitration, semaphore and queue order proofs"
	@echo "  formal-<run>     one proof ($(FORMAL_NAMES))"
	@echo "  model-report     the reference model's accuracy figures"
	@echo "  synth-<top>      synthesis and timing of one unit top"
	@echo "  synth            synthesis and timing of the full-size top"
	@echo "  synth-summary    one line per synthesized block"
	@echo "  equiv-<top>      equivalence of a synthesized netlist with its RTL"
	@echo "  pnr              layout of the PE and the reduced array tile, with sign-off checks"
	@echo "  gate-test        job sets on the synthesized reduced top under three memory timings (gate-test-<run>)"
	@echo "  gate-reset       synthesized reduced top from unknown state: control outputs known after reset"
	@echo "  perf-sv          the same as test-top_perf (perf-sv-tiled: test-top_perf_tiled)"
	@echo "  rowscale-sweep   row-scale cost of the stated VEC at every placement of its statistics, in 32 parts"
	@echo "  clean            remove $(BUILD)/"
	@echo "Shipped builds: $(if $(TOP_SOURCE),$(BUILDS) of $(TOP),none yet ($(TOP) not found))"

all: lint elab test

clean:
	rm -rf $(BUILD)

# ---------------------------------------------------------------------------
# Lint

LINT_WAIVERS_VLT := rtl/lint_waivers.vlt
LINT_WAIVERS_SLANG := rtl/lint_waivers.slang
# Skip Verilator's optimization, which takes minutes on the full array and
# adds no lint warning
VERILATOR_LINT = verilator --lint-only -Wall -O0 $(LINT_WAIVERS_VLT)
SLANG_LINT = slang -q -Werror -f $(LINT_WAIVERS_SLANG)

# Lint one top in the shell: $1 label, $2 top, $3 parameters, $4 file lists
define lint_top
log=$(BUILD)/lint/$1.$2; \
if $(VERILATOR_LINT) --top-module $2 $(addprefix -G,$3) $(addprefix -f ,$4) > $$log.verilator.log 2>&1; \
then echo "lint $1 $2 verilator: ok"; \
else echo "lint $1 $2 verilator: FAILED"; cat $$log.verilator.log; status=1; fi; \
if $(SLANG_LINT) --top $2 $(addprefix -G ,$3) $(addprefix -f ,$4) > $$log.slang.log 2>&1; \
then echo "lint $1 $2 slang: ok"; \
else echo "lint $1 $2 slang: FAILED"; cat $$log.slang.log; status=1; fi
endef

.PHONY: $(addprefix lint-,$(UNITS) $(BUILDS))

$(addprefix lint-,$(UNITS)): lint-%:
	@mkdir -p $(BUILD)/lint; status=0; \
	for top in $(call unit_tops,$*); do \
	  $(call lint_top,$*,$$top,$($*_PARAMS),$(call unit_lists,$*)); \
	done; exit $$status

# Lint the shipped builds one at a time. Verilator takes about 8 GB for each,
# and two side by side beside the coverage builds have run a 23 GB machine
# out of memory.
$(addprefix lint-,$(BUILDS)): lint-%:
	@mkdir -p $(BUILD)/lint; status=0; \
	$(if $(TOP_SOURCE),,echo "lint $*: $(TOP) not found under rtl/"; exit 1;) \
	exec 9> $(BUILD)/lint/builds.lock; flock 9; \
	$(call lint_top,$*,$(TOP),$($*_PARAMS),$(TOP_LISTS)); \
	exit $$status

# Units that the inference build holds whole, each top with its default
# parameters, and whose packages no other unit imports. The build's lint then
# reads the same modules with the same parameters, options and waivers and
# gives the same warnings, so a lint of the unit alone would repeat about
# three minutes of CPU time for the full-size array. make lint-array still
# runs it alone.
LINT_IN_BUILD := array
LINT_UNITS := $(if $(CHECKED_BUILDS),$(filter-out $(LINT_IN_BUILD),$(CHECKED_UNITS)),$(CHECKED_UNITS))
LINT_THROUGH_BUILD := $(filter-out $(LINT_UNITS),$(CHECKED_UNITS))

lint: $(addprefix lint-,$(CHECKED_BUILDS) $(LINT_UNITS))
	@if [ -z "$(CHECKED_BUILDS)$(CHECKED_UNITS)" ]; then echo "lint: nothing to check"; exit 1; fi
	@$(if $(LOOSE_FOLDERS),echo "lint: $(LOOSE_FOLDERS) hold sources but no <unit>.f file list"; exit 1)
	@echo "lint: $(words $(CHECKED_BUILDS)) builds and $(words $(CHECKED_UNITS)) units clean$(if \
	  $(LINT_THROUGH_BUILD), ($(LINT_THROUGH_BUILD) through the inference build))"

# ---------------------------------------------------------------------------
# Elaboration

# Elaborate one top in the shell: $1 label, $2 top, $3 parameters, $4 file lists
define elab_top
log=$(BUILD)/elab/$1.$2.log; \
if $(call elab_cmd,$2,$3,$4) > $$log 2>&1; \
then echo "elab $1 $2: ok"; \
else echo "elab $1 $2: FAILED"; cat $$log; status=1; fi
endef

.PHONY: $(addprefix elab-,$(UNITS) $(BUILDS))

$(addprefix elab-,$(UNITS)): elab-%:
	@mkdir -p $(BUILD)/elab; status=0; \
	for top in $(call unit_tops,$*); do \
	  $(call elab_top,$*,$$top,$($*_PARAMS),$(call unit_lists,$*)); \
	done; exit $$status

$(addprefix elab-,$(BUILDS)): elab-%:
	@mkdir -p $(BUILD)/elab; status=0; \
	$(if $(TOP_SOURCE),,echo "elab $*: $(TOP) not found under rtl/"; exit 1;) \
	$(call elab_top,$*,$(TOP),$($*_PARAMS),$(TOP_LISTS)); \
	exit $$status

elab: $(addprefix elab-,$(CHECKED_BUILDS) $(CHECKED_UNITS))
	@if [ -z "$(CHECKED_BUILDS)$(CHECKED_UNITS)" ]; then echo "elab: nothing to check"; exit 1; fi
	@$(if $(LOOSE_FOLDERS),echo "elab: $(LOOSE_FOLDERS) hold sources but no <unit>.f file list"; exit 1)
	@echo "elab: $(words $(CHECKED_BUILDS)) builds and $(words $(CHECKED_UNITS)) units clean"

# ---------------------------------------------------------------------------
# Tests

TESTS :=
KNOWN_ISSUES := dv/tests/known_issues.txt
-include dv/tests/*/test.mk

.PHONY: $(addprefix test-,$(TESTS)) $(addprefix test-run-,$(TESTS))

# Run one test and fail on its failure
$(addprefix test-,$(TESTS)): test-%:
	@$(call sim_test,$*)

# Run one test for the summary, which decides the outcome
$(addprefix test-run-,$(TESTS)): test-run-%:
	@$(call sim_test,$*) --no-fail $(if $(filter $*,$(COVERAGE_PREBUILT)),--prebuilt)

# Start the longest tests first, so that a parallel run does not end on one
# of them started last. The list holds every test that took 40 s of CPU time
# or more, longest first, and a pattern takes every part of a split test.
TESTS_FIRST := array_transpose_rate top_perf_tiled top_dma_under_gemm array_out_mem_rate_% \
  top_store_error_sweep% top_dma_error_take top_vq_largest top_training_focus_% top_vq_abort_% top_rowscale_abort \
  softmax_rowscale_place top_perf top_error_store_races top_random_shipped model array_tile_sweep_% softmax_rate_% \
  top_transpose top_dwconv array_rate softmax_rows_long array_small top_shipped_bf16 vq_softmax_throughput \
  top_bf16_conv top_transpose_rate top_conv_out_mem
TESTS_ORDERED = $(foreach t,$(TESTS_FIRST),$(filter $t,$(TESTS))) $(filter-out $(TESTS_FIRST),$(TESTS))

test: $(addprefix test-run-,$(TESTS_ORDERED))
	@$(PYTHON) dv/run_test.py summary --out $(BUILD)/test --known $(KNOWN_ISSUES) $(TESTS)

# ---------------------------------------------------------------------------
# Mutants

# MUTANTS_BASELINE names the test folder of a run of this same tree, whose
# results then stand in for the unmutated runs
MUTANTS_BASELINE ?=

mutants:
	@$(PYTHON) dv/mutants/run.py --table dv/mutants/table.csv --known $(KNOWN_ISSUES) --jobs $(JOBS) \
	  --work $(BUILD)/mutants $(if $(MUTANTS_BASELINE),--baseline-from $(MUTANTS_BASELINE))

# Print the values that the test command lines look up once in a make run,
# as make settings. The runner passes them to the make of every copy, which
# would otherwise look them up again for each mutant.
.PHONY: mutants-lookups
mutants-lookups:
	@printf '%s\n' $(if $(foreach t,$(TESTS),$(call sim_script,$t,build)$(call sim_script,$t,run)),) \
	  $(foreach v,$(filter _cached_%,$(.VARIABLES)),'$v=$($v)')
# ---------------------------------------------------------------------------
# Coverage

# Every simulated test runs under Verilator with coverage in its own build
# folder; the report merges the data and judges lines and branches of rtl/.
# Tests of the full-size array, alone or in the top or its job testbench, are
# left out: their Verilator model is hundreds of megabytes of C++ that takes
# longer to compile than the whole regression, and the reduced-size tests run
# the same lines.
COVERAGE_BUILD := $(BUILD)/coverage
COVERAGE_FULL_SIZE = $(foreach t,$(TESTS),$(if $(filter dv_array_tb dv_npu_top dv_gate_job_tb,$($t_TOP)),$(if \
  $(filter ROWS=%,$($t_PARAMS)),,$t)))
COVERAGE_TESTS = $(filter-out $(COVERAGE_FULL_SIZE),$(foreach t,$(TESTS),$(if $(filter cocotb sv,$($t_KIND)),$t)))

.PHONY: coverage

coverage:
	@echo "coverage: $(words $(COVERAGE_TESTS)) tests; left out at full size: $(strip $(COVERAGE_FULL_SIZE))"
	@rm -f $(COVERAGE_BUILD)/test/*/status $(COVERAGE_BUILD)/test/*/coverage.dat
	@status=0; \
	$(MAKE) --no-print-directory SIM=verilator SIM_COVERAGE=1 BUILD=$(COVERAGE_BUILD) coverage-run || status=1; \
	$(PYTHON) dv/run_test.py summary --out $(COVERAGE_BUILD)/test --known $(KNOWN_ISSUES) \
	  --registered "$(TESTS)" $(COVERAGE_TESTS) || status=1; \
	$(PYTHON) dv/coverage/report.py --build $(COVERAGE_BUILD) --exclusions dv/coverage/exclusions.txt \
	  $(COVERAGE_TESTS) || status=1; \
	exit $$status

# Every reduced top test takes the semaphore probes of the random tests in
# the coverage run, so that all of them share one model per build. The
# probes only watch, and their one assertion holds in every test.
COVERAGE_TOP_PROBES := dv/bind/top/top_bind.f
ifeq ($(SIM_COVERAGE),1)
$(foreach t,$(COVERAGE_TESTS),$(if $(filter dv_npu_top,$($t_TOP)),$(if $(filter $(COVERAGE_TOP_PROBES),$($t_FILES)),,$(eval \
  $t_FILES += $(COVERAGE_TOP_PROBES)))))
endif

# Build each Verilator model once, ahead of the tests that share it, and
# start the tests once their model is built, so that no test holds a job slot
# while another compiles its model. The top and the scratchpad testbench
# compile longest, so their models start first.
COVERAGE_SLOW_MODELS := dv_npu_top dv_spm_tb dv_array_tb
coverage_model = $(subst =,~,$(subst $() $(),+,$(strip $(call verilator_key,$1))))
COVERAGE_BUILDERS := $(strip $(foreach t,$(COVERAGE_TESTS),$(if $(coverage_builder_$(call coverage_model,$t)),,$(eval \
  coverage_builder_$(call coverage_model,$t) := $t)$t)))
COVERAGE_BUILD_ORDER := $(foreach m,$(COVERAGE_SLOW_MODELS),$(foreach t,$(COVERAGE_BUILDERS),$(if $(filter $m,$($t_TOP)),$t))) \
  $(foreach t,$(COVERAGE_BUILDERS),$(if $(filter $(COVERAGE_SLOW_MODELS),$($t_TOP)),,$t))

# Run the longest tests first, so that the run does not end on one of them
# started last. The list holds those that took longest in a coverage run, and
# a pattern takes every part of a split test.
COVERAGE_LONGEST := top_store_error_sweep% top_vq_abort_% top_rowscale_abort top_vq_largest top_dma_error_take \
  top_training_focus_% top_error_store_races top_random_inference_1 top_retire_queue top_dma2_2 \
  top_error_clear_races top_dwconv top_random_training_2 array_small
COVERAGE_ORDER := $(foreach t,$(COVERAGE_LONGEST),$(filter $t,$(COVERAGE_TESTS))) \
  $(filter-out $(COVERAGE_LONGEST),$(COVERAGE_TESTS))

.PHONY: $(addprefix coverage-build-,$(COVERAGE_BUILDERS))
$(addprefix coverage-build-,$(COVERAGE_BUILDERS)): coverage-build-%:
	@$(call sim_test,$*) --build-only

# A test of the coverage run skips the build, which its builder has run
# ahead of it, because the check that the model is up to date costs about
# 0.2 s of CPU time in every test
ifeq ($(SIM_COVERAGE),1)
$(foreach t,$(COVERAGE_TESTS),$(eval test-run-$t: coverage-build-$(coverage_builder_$(call coverage_model,$t))))
COVERAGE_PREBUILT := $(COVERAGE_TESTS)
endif

# The summary follows in the coverage target, so that it also names the tests
# of a model that failed to build, which make then leaves out
.PHONY: coverage-run
coverage-run: $(addprefix coverage-build-,$(COVERAGE_BUILD_ORDER)) $(addprefix test-run-,$(COVERAGE_ORDER))

# ---------------------------------------------------------------------------
# Formal proofs

# Each entry is a folder under dv/formal/ and a task of its .sby file. The
# shipped-size wait bounds of the scratchpad arbiter are left out because the
# proof does not finish, not even with one port watched at a time; the reduced
# and medium tasks prove them. The queue order task is bounded at 12 cycles.
FORMAL_RUNS := spm/dv_spm_arb.sby:reduced spm/dv_spm_arb.sby:medium \
  spm/dv_spm_arb.sby:shipped_safety cmd/dv_cmd_sem.sby: \
  spm/dv_spm_window.sby:slots2 spm/dv_spm_window.sby:slots4 \
  dma/dv_dma_ld.sby:ids4 dma/dv_dma_ld.sby:ids32 dma/dv_dma_st.sby:ids4 dma/dv_dma_st.sby:ids16 \
  cmd/dv_cmd_queue.sby:wait cmd/dv_cmd_queue.sby:order
FORMAL_OUT := $(abspath $(BUILD))/formal

# Name each run after its file and task, as dv_spm_arb_reduced
formal_file = $(firstword $(subst :, ,$1))
formal_task = $(word 2,$(subst :, ,$1))
formal_name = $(basename $(notdir $(call formal_file,$1)))$(addprefix _,$(call formal_task,$1))
FORMAL_NAMES := $(foreach r,$(FORMAL_RUNS),$(call formal_name,$r))
$(foreach r,$(FORMAL_RUNS),$(eval formal_run_$(call formal_name,$r) := $r))

# Each proof runs on one core, so make -j runs them side by side
.PHONY: formal $(addprefix formal-,$(FORMAL_NAMES))
$(addprefix formal-,$(FORMAL_NAMES)): formal-%:
	@mkdir -p $(FORMAL_OUT); \
	file=$(call formal_file,$(formal_run_$*)); dir=dv/formal/$$(dirname $$file); \
	if (cd $$dir && sby -f -d $(FORMAL_OUT)/$* $$(basename $$file) $(call formal_task,$(formal_run_$*))) \
	  > $(FORMAL_OUT)/$*.log 2>&1 && grep -q "DONE (PASS" $(FORMAL_OUT)/$*.log; \
	then echo "formal $*: proved"; \
	else echo "formal $*: FAILED, see $(FORMAL_OUT)/$*.log"; exit 1; fi

formal: $(addprefix formal-,$(FORMAL_NAMES))
	@echo "formal: $(words $(FORMAL_NAMES)) proofs passed"

include tools/syn.mk
