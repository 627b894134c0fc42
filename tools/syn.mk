# Synthesis, layout and equivalence checks

FLOW_HOME ?= /opt/orfs/flow
SYN_OUT := $(BUILD)/syn
SYN_THREADS ?= $(JOBS)
SYN_PLATFORM := $(FLOW_HOME)/platforms/asap7
SYN_LIB_DIR := $(SYN_PLATFORM)/lib/NLDM

# Slow-corner standard cells first, for their time unit, then the macros
SYN_STD_LIBS := $(addprefix $(SYN_LIB_DIR)/asap7sc7p5t_, \
  AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
  OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz)
SYN_MACRO_LIBS := $(SYN_LIB_DIR)/fakeram7_256x256.lib
SYN_LIBS := $(SYN_STD_LIBS) $(SYN_MACRO_LIBS)

empty :=
space := $(empty) $(empty)
comma := ,
commas = $(subst $(space),$(comma),$(strip $1))

# Blocks: each top with the unit folder that holds it
SYN_TABLE := dv_pe:pe dv_spm:spm dv_dma:dma dv_axi_mux:dma dv_vq:vq dv_smx_path:vq dv_array:array \
  dv_cmd:cmd dv_regs:cmd dv_smx_partials:vq dv_smx_rowend:vq dv_npu_top:top
syn_unit = $(patsubst $1:%,%,$(filter $1:%,$(SYN_TABLE)))
syn_exists = $(and $(wildcard rtl/$(call syn_unit,$1)/$(call syn_unit,$1).f), \
  $(shell grep -lE '^\s*module\s+$1\b' rtl/$(call syn_unit,$1)/*.sv 2>/dev/null))
SYN_ALL := $(foreach e,$(SYN_TABLE),$(firstword $(subst :, ,$e)))
SYN_BLOCKS := $(foreach b,$(SYN_ALL),$(if $(call syn_exists,$b),$b))
SYN_UNIT_BLOCKS := $(filter-out dv_npu_top,$(SYN_BLOCKS))

# Per-block settings
dv_npu_top_SYN_SDC := syn/dv_npu_top.sdc
# The training build is the superset, so the full-size run times it
dv_npu_top_SYN_PARAMS ?= TRAINING=1
# Blocks that are only synthesized aim at 85% of the period, so that they
# meet it before layout buffers their high-fanout nets (see tools/syn.tcl).
# Blocks that are laid out keep the full period and leave that to layout.
SYN_NETLIST_AIM := 0.85
$(foreach b,dv_npu_top dv_spm dv_dma dv_axi_mux dv_vq dv_smx_path dv_cmd dv_regs dv_smx_partials dv_smx_rowend,$(eval $b_SYN_AIM := $(SYN_NETLIST_AIM)))
# The vector unit and the command processor are timed in their training build
dv_vq_SYN_PARAMS := TRAINING=1
dv_cmd_SYN_PARAMS := TRAINING=1
# Blocks that also report the worst path into each of their units
dv_npu_top_SYN_ENDS := 1000000
dv_vq_SYN_ENDS := 200000
dv_spm_SYN_ENDS := 200000
dv_cmd_SYN_ENDS := 200000
dv_dma_SYN_ENDS := 200000
dv_pe_SYN_STAGES := 1
dv_pe_SYN_REF := 1
# Keep the drain's FP32 adder too. Flattened, its eight copies came out
# differently on the full-size top, one of them 48 ps short of the clock.
dv_array_SYN_KEEP := dv_pe dv_pe_fadd
dv_npu_top_SYN_KEEP := dv_pe dv_pe_fadd
# Kept modules inside a unit, dropped where that unit is a black box,
# because gatesyn refuses to keep a module that it has not read
dv_array_drain_SYN_INSIDE := dv_pe_fadd
syn_keep = $(filter-out $2 $(foreach b,$2,$($b_SYN_INSIDE)),$($1_SYN_KEEP))
syn_sdc = $(or $($1_SYN_SDC),syn/constraints.sdc)
syn_lists = $(call unit_lists,$(call syn_unit,$1))

# Synthesize one block: $1 top, $2 output folder, $3 parameters, $4 file lists, $5 SDC,
# $6 1 to write the equivalence reference, $7 1 to write the stages, $8 black boxes
define syn_run
mkdir -p $2 && echo "synth $1: $(or $3,default parameters) -> $2" && \
if TMPDIR=/tmp gatesyn tools/syn.tcl top=$1 out=$2 sdc=$5 lists=$(call commas,$4) \
    params=$(call commas,$3) libs=$(call commas,$(SYN_LIBS)) threads=$(SYN_THREADS) \
    stages=$(or $7,$($1_SYN_STAGES),0) keep=$(call commas,$(call syn_keep,$1,$8)) boxes=$(call commas,$8) \
    ref=$(or $($1_SYN_REF),$6,0) ends=$(or $($1_SYN_ENDS),0) aim=$(or $($1_SYN_AIM),1) > $2/syn.log 2>&1; \
then $(PYTHON) tools/syn_report.py check $2; \
else echo "synth $1: gatesyn failed, see $2/syn.log"; tail -20 $2/syn.log; exit 1; fi
endef

.PHONY: synth synth-units synth-summary $(addprefix synth-,$(SYN_ALL))

$(addprefix synth-,$(SYN_ALL)): synth-%:
	@$(if $(call syn_exists,$*),,echo "synth $*: module not found under rtl/"; exit 1;) \
	$(call syn_run,$*,$(SYN_OUT)/$*,$($*_SYN_PARAMS),$(call syn_lists,$*),$(call syn_sdc,$*))

synth-units: $(addprefix synth-,$(SYN_UNIT_BLOCKS))
	@$(PYTHON) tools/syn_report.py summary $(addprefix $(SYN_OUT)/,$(SYN_UNIT_BLOCKS))

synth: synth-dv_npu_top
	@$(PYTHON) tools/syn_report.py summary $(SYN_OUT)/dv_npu_top

# One line per block that has reports
synth-summary:
	@$(PYTHON) tools/syn_report.py summary $(wildcard $(addprefix $(SYN_OUT)/,$(SYN_ALL) pnr/*/syn))

# ---------------------------------------------------------------------------
# Equivalence of a synthesized or routed netlist with its RTL

EQ_BUDGET ?= 1800
EQ_THREADS ?= 2
EQ_LIBS = [$(call commas,$(foreach l,$(SYN_LIBS),'$l'))]

# Write the job and prove; the inputs lie in $2/in: $1 label, $2 work folder, $3 golden
# files, $4 candidate files, $5 top, $6 extra job lines. Only exit 0 passes.
define eq_check
printf '%s\n' \
  "input_paths:" \
  "  - [$(call commas,$(foreach f,$3,'in/$f'))]" \
  "  - [$(call commas,$(foreach f,$4,'in/$f'))]" \
  "verilog_design1_top: '$5'" \
  "verilog_design2_top: '$5'" \
  "liberty_files: $(EQ_LIBS)" \
  "mode: replace" \
  "clock: ['clk']" \
  "reset: {rst_n: 0}" \
  "reset_cycles: 2" \
  "budget_wall_s: $(EQ_BUDGET)" \
  "threads: $(EQ_THREADS)" \
  "report_json: report.json" \
  $6 > $2/job.yaml && \
cd $2 && start=$$(date +%s) && if eqcheck --config job.yaml > eqcheck.log 2>&1; \
then echo $$(( $$(date +%s) - start )) > passed; echo "eqcheck $1: equivalent in $$(cat passed) s ($2)"; \
else status=$$?; echo "eqcheck $1: FAILED with exit $$status after $$(( $$(date +%s) - start )) s, see $2/eqcheck.log"; \
  grep -i 'verdict' eqcheck.log | tail -3; exit 1; fi
endef

# Prove one netlist against the reference of its synthesis run: $1 top, $2 work folder,
# $3 netlist, $4 synthesis folder, $5 extra job lines, $6 label if not the top
define eq_run
rm -rf $2 && mkdir -p $2/in && cp $3 $2/in/net.v && cp $4/ref.v $4/ref.v.boxes $2/in/ && \
$(if $(wildcard $4/stages),cp -r $4/stages $2/in/stages && ) \
$(call eq_check,$(or $6,$1),$2,ref.v ref.v.boxes,net.v ref.v.boxes,$1,"golden_x: $(or $($1_EQ_X),free)" "coarse_cells: true" \
  $(if $(wildcard $4/stages),"hints: ['in/stages']") $5)
endef

# Prove the routed netlist against the synthesized one: $1 block
define eq_layout
rm -rf $(PNR_OUT)/$1/eq/layout && mkdir -p $(PNR_OUT)/$1/eq/layout/in && \
cp $(PNR_OUT)/$1/syn/net.v $(PNR_OUT)/$1/eq/layout/in/net.v && \
cp $(call pnr_results,$1)/6_final.v $(PNR_OUT)/$1/eq/layout/in/final.v && \
$(call eq_check,$1 layout,$(PNR_OUT)/$1/eq/layout,net.v,final.v,$1,"coarse_cells: false" "golden_x: free" $(pnr_eq_job))
endef

.PHONY: equiv $(addprefix equiv-,$(SYN_ALL))

$(addprefix equiv-,$(SYN_ALL)): equiv-%: synth-%
	@$(call eq_run,$*,$(SYN_OUT)/$*/eq,$(SYN_OUT)/$*/net.v,$(SYN_OUT)/$*)

equiv: equiv-dv_pe

# ---------------------------------------------------------------------------
# Layout under the stock flow, with the synthesized netlist handed to it

SYN_BC_LIBS := $(subst _SS_,_FF_,$(SYN_STD_LIBS))
PNR_BLOCKS := dv_pnr_tile dv_pe
PNR_OUT := $(SYN_OUT)/pnr
PNR_CORES ?= $(JOBS)
PNR_EQ_JOBS ?= 2

# Both blocks are laid out in the training build, the superset, which holds
# the BF16 decode, the transpose stages and the result-store writer.
# PNR_TRAINING=0 lays out the inference build instead.
PNR_TRAINING ?= 1

# The tile is a thin wrapper in syn/ around the reduced array and scratchpad
dv_pnr_tile_PNR_CONFIG := syn/tile/config.mk
dv_pnr_tile_PNR_LISTS := rtl/common/common.f rtl/spm/spm.f rtl/pe/pe.f rtl/array/array.f syn/tile/tile.f

# Neither the whole tile nor the array with its PEs as black boxes gave an
# answer within the budget, so the tile is built and proved unit by unit,
# bottom up. Each unit is synthesized alone, with the units before it as
# black boxes, and proved against its own reference. The unit netlists are
# joined for layout, and the routed netlist is proved against the joined one.
# A unit is named after its top, or gives the top in UNIT_TOP where one
# module is a unit with several sets of parameters. Its parameters are those
# of its instance, which box_params.py checks.
dv_pnr_tile_UNITS := dv_pe dv_stream_walk $(addprefix dv_stream_port_,a0 a1 b) \
  $(addprefix dv_stream_lane_,a0 a1 a2 a3 b0 b1) $(if $(filter 1,$(PNR_TRAINING)),dv_stream_transpose_a dv_stream_transpose_b) \
  dv_stream_issue dv_array_reload dv_array_drain dv_array_writer dv_array dv_pnr_tile
dv_pnr_tile_UNIT_PARAMS_dv_pe := TRAINING=$(PNR_TRAINING)
dv_pnr_tile_UNIT_PARAMS_dv_stream_walk := ROWS=4 COLS=2 TRAINING=$(PNR_TRAINING)
# Ports as each lane builds them: an A lane reads data on its first port and
# data and scales on its second, a B lane data, scales and indices on its one.
# In the training build the first port of every lane also serves its side's
# transpose stage.
$(foreach p,a0 a1 b,$(eval dv_pnr_tile_UNIT_TOP_dv_stream_port_$p := dv_stream_port))
dv_pnr_tile_UNIT_PARAMS_dv_stream_port_a0 := DATA_DEPTH=8 SCALE_DEPTH=4 SCALES=0 INDICES=0 SHARED=$(PNR_TRAINING) SHARED_DEPTH=16
dv_pnr_tile_UNIT_PARAMS_dv_stream_port_a1 := DATA_DEPTH=8 SCALE_DEPTH=4 SCALES=1 INDICES=0 SHARED=0 SHARED_DEPTH=16
dv_pnr_tile_UNIT_PARAMS_dv_stream_port_b := DATA_DEPTH=12 SCALE_DEPTH=4 SCALES=1 INDICES=1 SHARED=$(PNR_TRAINING) SHARED_DEPTH=32
$(foreach i,0 1 2 3,$(eval dv_pnr_tile_UNIT_TOP_dv_stream_lane_a$i := dv_stream_lane) \
  $(eval dv_pnr_tile_UNIT_PARAMS_dv_stream_lane_a$i := LANE=$i DATA_DEPTH=8 TILE_DEPTH=8 SHARED=$(PNR_TRAINING) SHARED_DEPTH=16 SECOND=1))
$(foreach i,0 1,$(eval dv_pnr_tile_UNIT_TOP_dv_stream_lane_b$i := dv_stream_lane) \
  $(eval dv_pnr_tile_UNIT_PARAMS_dv_stream_lane_b$i := LANE=$i DATA_DEPTH=12 TILE_DEPTH=8 SHARED=$(PNR_TRAINING) SHARED_DEPTH=32 INDICES=1))
# Transpose stages, a unit each, to keep their row stores out of the array's proof
$(foreach s,a b,$(eval dv_pnr_tile_UNIT_TOP_dv_stream_transpose_$s := dv_stream_transpose))
dv_pnr_tile_UNIT_PARAMS_dv_stream_transpose_a := LANES=4 DEPTH=16 SEG_DEPTH=8
dv_pnr_tile_UNIT_PARAMS_dv_stream_transpose_b := LANES=2 DEPTH=32 SEG_DEPTH=8
dv_pnr_tile_UNIT_PARAMS_dv_stream_issue := ROWS=4 COLS=2 TILE_DEPTH=4
dv_pnr_tile_UNIT_PARAMS_dv_array_reload := ROWS=4 COLS=2 TILE_DEPTH=4 START_DELAY=3
dv_pnr_tile_UNIT_PARAMS_dv_array_drain := ROWS=4 COLS=2 TILE_DEPTH=4 ROW_DEPTH=8
dv_pnr_tile_UNIT_PARAMS_dv_array_writer := TRAINING=$(PNR_TRAINING) ROW_DEPTH=8
dv_pnr_tile_UNIT_PARAMS_dv_array := ROWS=4 COLS=2 TRAINING=$(PNR_TRAINING)
dv_pnr_tile_UNIT_PARAMS_dv_pnr_tile := TRAINING=$(PNR_TRAINING)

dv_pe_PNR_CONFIG := syn/pe/config.mk
dv_pe_PNR_LISTS = $(call syn_lists,dv_pe)
dv_pe_PNR_PARAMS := TRAINING=$(PNR_TRAINING)

pnr_results = $(PNR_OUT)/$1/flow/results/asap7/$1/base
pnr_flow = $(MAKE) --no-print-directory -C $(PNR_OUT)/$1/flow -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/$($1_PNR_CONFIG) WORK_HOME=$(CURDIR)/$(PNR_OUT)/$1/flow \
  OPENROAD_EXE=$$(command -v laypnr) NUM_CORES=$(PNR_CORES) \
  SYNTH_NETLIST_FILES=$(CURDIR)/$(PNR_OUT)/$1/syn/net.v

pnr_eq_job := "ignored_cells: ['TAPCELL*', 'FILLER*', 'DECAP*']"

# Units of a block: $1 block, $2 unit
unit_top = $(or $($1_UNIT_TOP_$2),$2)
unit_dir = $(PNR_OUT)/$1/syn/$2
units_before = $(wordlist 1,$(words $(call position,$2,$($1_UNITS))),$($1_UNITS))
position = $(if $(filter $1,$(firstword $2)),x,x $(call position,$1,$(wordlist 2,$(words $2),$2)))
unit_lower = $(filter-out $2,$(call units_before,$1,$2))
unit_boxes = $(sort $(filter-out $(call unit_top,$1,$2),$(foreach u,$(call unit_lower,$1,$2),$(call unit_top,$1,$u))))
unit_spec = $(call unit_top,$1,$2):$(call commas,$($1_UNIT_PARAMS_$2))

# Synthesize the units of a block one by one and join their netlists: $1 block
define pnr_units
$(foreach u,$($1_UNITS),$(call syn_run,$(call unit_top,$1,$u),$(call unit_dir,$1,$u),$($1_UNIT_PARAMS_$u),$($1_PNR_LISTS),syn/constraints.sdc,1,1,$(call unit_boxes,$1,$u)) && \
  $(call unit_params_off,$1,$u) && ) \
$(PYTHON) tools/box_params.py join $(PNR_OUT)/$1/syn/net.v \
  $(foreach u,$($1_UNITS),--unit $(call unit_dir,$1,$u)/net.v:$(call unit_spec,$1,$u) --boxes $(call unit_dir,$1,$u)/ref.v.boxes) && \
echo "synth $1: joined $(words $($1_UNITS)) units into $(PNR_OUT)/$1/syn/net.v"
endef

# Drop the parameters that gatesyn writes on black-box instances, after
# checking them against those of the units below, and name boxes with several
# sets of parameters as the reference does: $1 block, $2 unit
unit_params_off = mv $(call unit_dir,$1,$2)/net.v $(call unit_dir,$1,$2)/built.v && \
  $(PYTHON) tools/box_params.py strip $(call unit_dir,$1,$2)/built.v $(call unit_dir,$1,$2)/net.v \
  --boxes $(call unit_dir,$1,$2)/ref.v.boxes \
  $(foreach u,$(call unit_lower,$1,$2),--box $(call unit_spec,$1,$u))

.PHONY: pnr $(foreach s,pnr pnr-layout pnr-check,$(addprefix $s-,$(PNR_BLOCKS)))

# Lay out one block after the other, then judge all in one table
pnr:
	@start=$$(date +%s); $(foreach b,$(PNR_BLOCKS),$(MAKE) --no-print-directory pnr-$b; \
	  echo "pnr $b: $$(( $$(date +%s) - start )) s since the start";) true
	@$(PYTHON) tools/syn_report.py pnr $(addprefix $(PNR_OUT)/,$(PNR_BLOCKS))

$(addprefix pnr-,$(PNR_BLOCKS)): pnr-%: pnr-layout-%
	@$(MAKE) --no-print-directory pnr-check-$*

# Synthesize and lay out
$(addprefix pnr-layout-,$(PNR_BLOCKS)): pnr-layout-%: pnr-syn-%
	@$(MAKE) --no-print-directory pnr-flow-$*

.PHONY: $(addprefix pnr-syn-,$(PNR_BLOCKS))
$(addprefix pnr-syn-,$(PNR_BLOCKS)): pnr-syn-%:
	@rm -rf $(PNR_OUT)/$* && mkdir -p $(PNR_OUT)/$*/flow
	@$(if $($*_UNITS),$(call pnr_units,$*),$(call syn_run,$*,$(PNR_OUT)/$*/syn,$($*_PNR_PARAMS),$($*_PNR_LISTS),syn/constraints.sdc,1))

# Lay out the synthesized netlist
.PHONY: $(addprefix pnr-flow-,$(PNR_BLOCKS))
$(addprefix pnr-flow-,$(PNR_BLOCKS)): pnr-flow-%:
	@rm -rf $(PNR_OUT)/$*/flow && mkdir -p $(PNR_OUT)/$*/flow
	@echo "pnr $*: layout in $(PNR_OUT)/$*/flow"
	@start=$$(date +%s); if TMPDIR=/tmp $(call pnr_flow,$*) finish > $(PNR_OUT)/$*/flow/flow.log 2>&1; \
	then echo "pnr $*: layout done in $$(( $$(date +%s) - start )) s"; \
	else echo "pnr $*: layout FAILED, see $(PNR_OUT)/$*/flow/flow.log"; tail -20 $(PNR_OUT)/$*/flow/flow.log; exit 1; fi

# Time both corners, prove the routed netlist and run it from X
$(addprefix pnr-check-,$(PNR_BLOCKS)): pnr-check-%:
	@cd $(PNR_OUT)/$*/flow && DESIGN_NAME=$* RESULTS=results/asap7/$*/base REPORTS=reports/asap7/$*/base \
	  WC_LIBS="$(SYN_STD_LIBS) $(SYN_MACRO_LIBS)" BC_LIBS="$(SYN_BC_LIBS) $(SYN_MACRO_LIBS)" \
	  laypnr -exit -no_splash $(CURDIR)/syn/pnr_report.tcl > signoff.log 2>&1 \
	  || { echo "pnr $*: sign-off report FAILED"; tail -20 signoff.log; exit 1; }
	@-$(MAKE) --no-print-directory pnr-eq-$*
	@-$(MAKE) --no-print-directory pnr-xsim-$*
	@$(PYTHON) tools/syn_report.py pnr $(PNR_OUT)/$*

# Prove the routed netlist against the RTL, whole or unit by unit, with
# PNR_EQ_JOBS proofs side by side. A unit proof that passed on the current
# unit netlist is kept, so pnr-units-eq-<block> can run while the block is
# laid out. proofs.txt names every proof that the report must find passed.
eq_unit_fresh = [ $(PNR_OUT)/$1/eq/$2/passed -nt $(call unit_dir,$1,$2)/net.v ]

define pnr_unit_eq_rule
.PHONY: pnr-eq-unit-$1-$2
pnr-eq-unit-$1-$2:
	@if $$(call eq_unit_fresh,$1,$2); then echo "eqcheck $2: equivalent, proved on this netlist before"; \
	else $$(call eq_run,$$(call unit_top,$1,$2),$$(PNR_OUT)/$1/eq/$2,$$(call unit_dir,$1,$2)/net.v,$$(call unit_dir,$1,$2),,$2); fi
endef
$(foreach b,$(PNR_BLOCKS),$(foreach u,$($b_UNITS),$(eval $(call pnr_unit_eq_rule,$b,$u))))

.PHONY: $(addprefix pnr-eq-layout-,$(PNR_BLOCKS))
$(addprefix pnr-eq-layout-,$(PNR_BLOCKS)): pnr-eq-layout-%:
	@$(call eq_layout,$*)

.PHONY: $(addprefix pnr-eq-,$(PNR_BLOCKS)) $(addprefix pnr-units-eq-,$(PNR_BLOCKS))
$(addprefix pnr-eq-,$(PNR_BLOCKS)): pnr-eq-%:
	@mkdir -p $(PNR_OUT)/$*/eq
	@printf '%s\n' $(if $($*_UNITS),$($*_UNITS) layout,rtl) > $(PNR_OUT)/$*/eq/proofs.txt
	@$(if $($*_UNITS),$(MAKE) --no-print-directory -k -j$(PNR_EQ_JOBS) pnr-eq-layout-$* \
	  $(addprefix pnr-eq-unit-$*-,$($*_UNITS)), \
	  $(call eq_run,$*,$(PNR_OUT)/$*/eq/rtl,$(call pnr_results,$*)/6_final.v,$(PNR_OUT)/$*/syn,$(pnr_eq_job)))

$(addprefix pnr-units-eq-,$(PNR_BLOCKS)): pnr-units-eq-%:
	@mkdir -p $(PNR_OUT)/$*/eq
	@$(if $($*_UNITS),$(MAKE) --no-print-directory -k -j$(PNR_EQ_JOBS) $(addprefix pnr-eq-unit-$*-,$($*_UNITS)); \
	  for u in $($*_UNITS); do [ -f $(PNR_OUT)/$*/eq/$$u/passed ] || exit 1; done,echo "pnr $*: no units"; exit 1)

# ---------------------------------------------------------------------------
# Routed netlist from X in the simulator: reset, then every control output known

SYN_CELL_MODELS := $(wildcard $(SYN_PLATFORM)/verilog/stdcell/*RVT*.v) \
  $(SYN_PLATFORM)/verilog/stdcell/empty.v
dv_pe_PNR_TB := dv/tests/gate/dv_pe_gate_tb.sv
dv_pnr_tile_PNR_TB := dv/tests/gate/dv_pnr_tile_gate_tb.sv
dv_pnr_tile_PNR_MODELS := dv/tests/gate/fakeram7_256x256.sv
pnr_xsim_log = $(PNR_OUT)/$1/xsim/sim.log

.PHONY: $(addprefix pnr-xsim-,$(PNR_BLOCKS))

$(addprefix pnr-xsim-,$(PNR_BLOCKS)): pnr-xsim-%:
	@mkdir -p $(dir $(call pnr_xsim_log,$*))
	@if poppy sim --top $*_gate_tb --timescale 1ns/1ps -nospecify rtl/common/dv_pkg.sv $($*_PNR_TB) \
	    $(call pnr_results,$*)/6_final.v $(SYN_CELL_MODELS) $($*_PNR_MODELS) \
	    > $(call pnr_xsim_log,$*) 2>&1 && grep -q '^PASS' $(call pnr_xsim_log,$*); \
	then echo "xsim $*: control outputs known after reset from X"; \
	else echo "xsim $*: FAILED, see $(call pnr_xsim_log,$*)"; tail -20 $(call pnr_xsim_log,$*); exit 1; fi

# ---------------------------------------------------------------------------
# Netlist tests: the reduced training top, synthesized, in Poppy with the
# platform's cell models and no timing checks.
#
# Both tests are SV testbenches. Poppy drops its compiled fast forms for the
# rest of a run once the Python of a cocotb test starts inside it, and a
# netlist then runs about a hundred times slower in four to six times the
# memory. gate_job.py writes the job's start image and register program from
# the model, and afterwards compares the final memory, record and registers
# with the model.

GATE_OUT := $(SYN_OUT)/gate
GATE_NET := $(GATE_OUT)/syn/net.v
GATE_PARAMS := TRAINING=1 ROWS=4 COLS=2 BANKS=4 BANK_WORDS=256
GATE_ENV := NPU_TRAINING=1 NPU_ROWS=4 NPU_COLS=2 NPU_BANKS=4 NPU_BANK_WORDS=256
GATE_JOB := $(GATE_OUT)/job
GATE_RESET := $(GATE_OUT)/reset
GATE_SEED ?= 201
GATE_RESET_SEED ?= 202
GATE_TIMEOUT ?= 1800

# The SRAM model of dv/tests/gate replaces the platform's, whose writes OR
# into the old word
GATE_FILES := rtl/common/dv_pkg.sv $(GATE_NET) $(SYN_CELL_MODELS) dv/tests/gate/fakeram7_256x256.sv
gate_job = env PYTHONPATH=$(CURDIR)/dv:$(CURDIR)/dv/tests/gate $(GATE_ENV) \
  $(PYTHON) dv/tests/gate/gate_job.py $1 --out $(GATE_JOB) --seed $(GATE_SEED)

# Simulate the netlist, showing the progress lines: $1 target, $2 top,
# $3 testbench files and plusargs, $4 seed, $5 folder
define gate_sim
echo "$1: netlist simulation, log in $5/sim.log" && \
set -o pipefail && start=$$(date +%s) && \
if timeout $(GATE_TIMEOUT) /usr/bin/time -f '$1: %e s, %M KB peak' poppy sim --top $2 --timescale 1ns/1ps \
    -nospecify --seed $4 $(GATE_FILES) $3 2>&1 | tee $5/sim.log \
    | grep --line-buffered -E '^(cycle|out of reset|ring started|job done|axi memory|control|register|PASS|ERROR|$1:)' \
    | sed -u '/^$1:/!s/^/$1: /'; \
then echo "$1: simulation ended after $$(( $$(date +%s) - start )) s"; \
else echo "$1: simulation FAILED after $$(( $$(date +%s) - start )) s, see $5/sim.log"; tail -20 $5/sim.log; exit 1; fi
endef

.PHONY: gate-synth gate-test gate-job gate-reset $(addprefix gate-test-,$(GATE_RUNS))

gate-synth: $(GATE_NET)

$(GATE_NET): $(wildcard rtl/*/*.sv rtl/*/*.f syn/*.sdc)
	@$(call syn_run,dv_npu_top,$(GATE_OUT)/syn,$(GATE_PARAMS),$(call syn_lists,dv_npu_top),$(call syn_sdc,dv_npu_top))

# Prepare the job from the model, run it on the netlist, compare with the model
gate-job: gate-synth
	@rm -rf $(GATE_JOB) && mkdir -p $(GATE_JOB)
	@$(call gate_job,prepare)
	@$(call gate_sim,gate-job,dv_gate_job_tb,dv/tests/gate/dv_gate_axi_mem.sv dv/tests/gate/dv_gate_job_tb.sv \
	  +mem=$(GATE_JOB)/mem.hex +regs=$(GATE_JOB)/regs.txt +dump=$(GATE_JOB)/dump.txt,$(GATE_SEED),$(GATE_JOB))
	@$(call gate_job,check)

# The job sets of dv/tests/gate/test.mk (GATE_RUNS), one netlist run each
gate_set = env PYTHONPATH=$(CURDIR)/dv:$(CURDIR)/dv/tests/gate $(GATE_ENV) \
  $(PYTHON) dv/tests/gate/gate_job.py $1 --set $(GATE_SET_$2) --seed $(GATE_SEED_$2) --out $(GATE_OUT)/run-$2 \
  --known $(KNOWN_ISSUES)
gate-test: $(addprefix gate-test-,$(GATE_RUNS))

$(addprefix gate-test-,$(GATE_RUNS)): gate-test-%: gate-synth
	@rm -rf $(GATE_OUT)/run-$* && mkdir -p $(GATE_OUT)/run-$*
	@$(call gate_set,prepare,$*)
	@$(call gate_sim,gate-test-$*,dv_gate_job_tb,dv/tests/gate/dv_gate_axi_mem.sv dv/tests/gate/dv_gate_job_tb.sv \
	  +mem=$(GATE_OUT)/run-$*/mem.hex +regs=$(GATE_OUT)/run-$*/regs.txt +dump=$(GATE_OUT)/run-$*/dump.txt \
	  +errors=$(GATE_OUT)/run-$*/errors.txt $(GATE_MEMORY_$*),$(GATE_SEED_$*),$(GATE_OUT)/run-$*)
	@$(call gate_set,check,$*)

# Start from unknown flops, SRAM words and inputs
gate-reset: gate-synth
	@rm -rf $(GATE_RESET) && mkdir -p $(GATE_RESET)
	@$(call gate_sim,gate-reset,dv_gate_reset_tb,dv/bind/spm/dv_ram_sp_checker.sv dv/tests/gate/gate_ram_bind.sv dv/tests/gate/dv_gate_reset_tb.sv +sram_x,$(GATE_RESET_SEED),$(GATE_RESET))
	@grep -q '^PASS' $(GATE_RESET)/sim.log || { echo "gate-reset: no PASS line, see $(GATE_RESET)/sim.log"; exit 1; }
