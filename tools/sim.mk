# Simulator command lines

# Poppy runs the regression; Verilator runs the same testbenches for coverage
SIM ?= poppy
# Wall-clock limits only stop a hung simulator, because the cycle watchdog
# fails a stuck test. Set each to at least twelve times the CPU time of the
# run or build, so that it stays at four times on a machine three times
# slower. The default covers runs of up to 50 s.
TEST_TIMEOUT ?= 600
SIM_COVERAGE ?= 0
# A Verilator model of the top compiles for up to 450 s of CPU time, and tests
# that share it wait for it under the build limit
VERILATOR_BUILD_TIMEOUT ?= 5400
# Compile jobs of one Verilator model, outside make's job server, whose slots
# the tests that wait on a shared model would otherwise hold
VERILATOR_BUILD_JOBS ?= 4
# Compile the models at -O1, one object per generated file. At the default
# -Os some generated files of the top and the scratchpad testbench take
# minutes each, and Verilator joins the files into as many units as its -j,
# so two compile jobs bound a build. The tests run longer at -O1, by far
# less than the compile time it saves. Cap the alias queries of value
# numbering, which took 40% of the compile of some files of the top: it cut
# the top's fast files by a fifth and the vq testbench's by a third, with no
# slower test.
VERILATOR_CXX_OPT ?= -O1 --param=sccvn-max-alias-queries-per-access=100
VERILATOR_OUTPUT_GROUPS ?= 0
# Every model compiles the same Verilator runtime files, about 20 s of CPU
# each time, so compile them through ccache where it is installed. Only the
# runtime files meet again, because the generated files differ per model.
VERILATOR_OBJCACHE ?= $(if $(shell command -v ccache),ccache)
VERILATOR_CCACHE_ENV = CCACHE_DIR=$(abspath $(BUILD))/ccache CCACHE_DEPEND=1
# Wall-clock limits of runs under Verilator with coverage, as a multiple of the test's own
VERILATOR_TIMEOUT_SCALE ?= 3
TIMESCALE := 1ns/1ps

# Every test process simulates on one thread and the pool runs one test a
# core. Poppy's default build threads and OpenBLAS's thread pool, started when
# NumPy loads, only add CPU time, about 1.3 s and 0.4 s a run.
POPPY_THREADS := --build-threads 1
TEST_THREAD_ENV := OPENBLAS_NUM_THREADS=1

# Look a value up once, on first use: $1 name, $2 shell command
cached = $(if $(filter undefined,$(origin _cached_$1)),$(eval _cached_$1 := $(shell $2)))$(_cached_$1)

COCOTB_PYTHON = $(call cached,python,cocotb-config --python-bin)
COCOTB_LIBPYTHON = $(call cached,libpython,cocotb-config --libpython)
COCOTB_ENTRY = $(call cached,entry,cocotb-config --pygpi-entry-point)
COCOTB_LIB_DIR = $(call cached,libdir,$(PYTHON) -m cocotb_tools.config --lib-dir)
COCOTB_SHARE = $(call cached,share,cocotb-config --share)
POPPY_VPI = $(call cached,vpi,cocotb-config --lib-name-path vpi icarus)

# Per-test fields, with their defaults
test_out = $(BUILD)/test/$1
test_seed = $(or $($1_SEED),1)
test_timeout = $(or $($1_TIMEOUT),$(TEST_TIMEOUT))
test_sources = $(foreach f,$($1_FILES),$(if $(filter %.f,$f),-f $f,$f))
test_python_path = $(abspath $($1_DIR)):$(CURDIR)/dv:$(CURDIR)

# Environment of a cocotb run
define cocotb_env
env COCOTB_TEST_MODULES=$($1_MODULE) \
  COCOTB_TOPLEVEL=$($1_TOP) \
  TOPLEVEL_LANG=verilog \
  COCOTB_RANDOM_SEED=$(call test_seed,$1) \
  COCOTB_RESULTS_FILE=$(abspath $(call test_out,$1))/results.xml \
  $(if $($1_TESTCASE),COCOTB_TEST_FILTER='$($1_TESTCASE)') \
  PYGPI_PYTHON_BIN=$(COCOTB_PYTHON) \
  GPI_USERS='$(COCOTB_LIBPYTHON);$(COCOTB_ENTRY)' \
  PYTHONPATH=$(call test_python_path,$1) \
  $(TEST_THREAD_ENV) \
  $($1_ENV)
endef

# Poppy
poppy_common = $(call test_sources,$1) --top $($1_TOP) --timescale $(TIMESCALE) $(POPPY_THREADS) \
  $(addprefix -G ,$($1_PARAMS)) $(addprefix -D,$($1_DEFINES))
poppy_random_init = $(if $($1_RANDOM_INIT),--two-state=random:$(call test_seed,$1) \
  --two-state-module $($1_RANDOM_INIT))

# A mutant run ends at its first error, which already decides it
SIM_FIRST_ERROR ?= 0
poppy_first_error = $(if $(filter 1,$(SIM_FIRST_ERROR)),--stop-after-errors 1)

poppy_build_sv = poppy sim --lint-only $(poppy_common)
poppy_run_sv = poppy sim $(poppy_common) $(poppy_random_init) $(poppy_first_error) --seed $(call test_seed,$1) \
  --status $(call test_out,$1)/sim.status --status-ended $($1_PLUSARGS)
poppy_check_sv = grep -q '^finish' $(call test_out,$1)/sim.status
# Lines of $error, $fatal and failed assertions, with the groups that the runner reads
poppy_error_lines = ^(ERROR|FATAL): ((?P<file>[^ :]+):(?P<line>[0-9]+): )?(?P<message>.*)$$

poppy_build_cocotb = poppy sim --lint-only $(poppy_common)
poppy_run_cocotb = $(cocotb_env) poppy sim $(poppy_common) $(poppy_random_init) $(poppy_first_error) \
  --seed $(call test_seed,$1) -vpi $(POPPY_VPI) $($1_PLUSARGS)
poppy_check_cocotb =

# Verilator
# Tests with the same top, sources, parameters and defines share one model,
# built under a lock by the first of them, so that a regression compiles each
# configuration once
verilator_key = $($1_TOP) $($1_FILES) $($1_PARAMS) $($1_DEFINES) $(SIM_COVERAGE) $(VERILATOR_CXX_OPT) \
  $(VERILATOR_OUTPUT_GROUPS) $(VERILATOR_PUBLIC) $(call verilator_config_hash,$1)
# Hash a test's key once per make, because its scripts name the folder three times
verilator_dir = $(BUILD)/verilator/$($1_TOP)-$(call cached,verilator_dir_$1,printf '%s' '$(strip $(verilator_key))' \
  | md5sum | cut -c1-12)
verilator_lock = flock $(verilator_dir).lock env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL \
  $(if $(VERILATOR_OBJCACHE),$(VERILATOR_CCACHE_ENV))
verilator_common = --top-module $($1_TOP) --timescale $(TIMESCALE) --assert \
  -Wno-fatal -Wno-lint -Wno-style -Mdir $(verilator_dir) -j 2 --output-groups $(VERILATOR_OUTPUT_GROUPS) \
  -MAKEFLAGS 'OPT_FAST="$(VERILATOR_CXX_OPT)"' $(if $(VERILATOR_OBJCACHE),-MAKEFLAGS OBJCACHE=$(VERILATOR_OBJCACHE)) \
  $(if $(filter 1,$(SIM_COVERAGE)),--coverage-line --coverage-user) \
  $(addprefix -G,$($1_PARAMS)) $(addprefix -D,$($1_DEFINES)) $(call test_sources,$1)
verilator_plusargs = +verilator+seed+$(call test_seed,$1) \
  $(if $($1_RANDOM_INIT),+verilator+rand+reset+2) \
  $(if $(filter 1,$(SIM_COVERAGE)),+verilator+coverage+file+$(call test_out,$1)/coverage.dat) \
  $($1_PLUSARGS)

verilator_build_sv = mkdir -p $(BUILD)/verilator && $(verilator_lock) verilator --binary --timing \
  --build-jobs $(VERILATOR_BUILD_JOBS) --x-initial unique $(verilator_common)
verilator_run_sv = $(verilator_dir)/V$($1_TOP) $(verilator_plusargs)
verilator_check_sv = grep -q 'Verilog [$$]finish' $(call test_out,$1)/sim.log
verilator_error_lines = ^(\[[0-9]+\] )?%(Error|Fatal): ((?P<file>[^ :]+):(?P<line>[0-9]+): )?(Assertion failed in [^ ]+: )?(?P<message>.*)$$

# A cocotb model makes public only the parameters and what its testbench
# reaches below the top, as the configuration file of the top lists it.
# Public parameters also keep the package scopes, whose coverage points would
# otherwise go with the functions that the model never calls. Every signal
# public (VERILATOR_PUBLIC=all) makes a coverage run of the top several times
# slower.
VERILATOR_CONFIG_DIR ?= dv/coverage
VERILATOR_PUBLIC ?= config
verilator_config = $(VERILATOR_CONFIG_DIR)/$($1_TOP).vlt
verilator_config_hash = $(if $(filter cocotb,$($1_KIND)),$(call cached,vlt_$($1_TOP),md5sum < $(call verilator_config,$1) | cut -c1-12))
verilator_public = $(if $(filter all,$(VERILATOR_PUBLIC)),--public-flat-rw,--public-params $(call verilator_config,$1))

verilator_build_cocotb = mkdir -p $(BUILD)/verilator && $(verilator_lock) verilator -cc --exe --build \
  --build-jobs $(VERILATOR_BUILD_JOBS) --x-initial unique $(verilator_common) \
  --vpi $(call verilator_public,$1) --prefix Vtop -o Vtop \
  -LDFLAGS '-Wl,-rpath,$(COCOTB_LIB_DIR) -L$(COCOTB_LIB_DIR) -lcocotbvpi_verilator' \
  $(COCOTB_SHARE)/lib/verilator/verilator.cpp
verilator_run_cocotb = $(cocotb_env) $(verilator_dir)/Vtop $(verilator_plusargs)
verilator_check_cocotb =

# Python tests run without a simulator
pytest_build = true
pytest_run = env PYTHONPATH=$(call test_python_path,$1) PYTHONDONTWRITEBYTECODE=1 $(TEST_THREAD_ENV) $($1_ENV) \
  $(PYTHON) -m pytest -q -p no:cacheprovider \
  --junitxml=$(abspath $(call test_out,$1))/results.xml $($1_FILES)
pytest_check =

# Write the test's scripts, then run them: $1 test name
sim_kind = $(filter cocotb sv,$($1_KIND))
sim_script = $(if $(filter pytest,$($1_KIND)),$(call pytest_$2,$1), \
  $(if $(sim_kind),$(call $(SIM)_$2_$(sim_kind),$1)))
define sim_test
$(shell mkdir -p $(call test_out,$1))$(file >$(call test_out,$1)/build.sh,$(call sim_script,$1,build))$(file >$(call test_out,$1)/run.sh,$(call sim_script,$1,run))$(file >$(call test_out,$1)/check.sh,$(call sim_script,$1,check))$(PYTHON) dv/run_test.py run --out $(call test_out,$1) --name $1 \
  --kind '$($1_KIND)' --top '$($1_TOP)' --module '$($1_MODULE)' --files '$($1_FILES)' \
  --known $(KNOWN_ISSUES) --error-lines '$($(SIM)_error_lines)' $(if $(filter verilator,$(SIM)),--build-timeout $(VERILATOR_BUILD_TIMEOUT) \
  --timeout $(shell expr $(call test_timeout,$1) \* $(VERILATOR_TIMEOUT_SCALE)),--timeout $(call test_timeout,$1))
endef
