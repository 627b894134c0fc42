# CI steps under one job server

SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c
.SUFFIXES:

LOG := build/ci

# Run one step of the project's Makefile into its log, then write its exit
# status and seconds beside the log: $1 step, $2 make options, $3 "show" to
# print the log as the step runs. The step's make joins this make's job
# server, so every step draws on the same slots.
define run_step
@echo "ci: make $1"; \
begin=$$(date +%s); \
$(MAKE) -f Makefile --no-print-directory -k $2 $1 $(if $3,2>&1 | tee $(LOG)/$1.log,> $(LOG)/$1.log 2>&1); \
echo $$? > $(LOG)/$1.status; \
echo $$(($$(date +%s) - begin)) > $(LOG)/$1.seconds
endef

# Run the lint, test, elab and mutant steps one after the other in one job,
# so that each step starts at once in the slot that the step before it leaves.
# As separate targets, each would wait for a free slot of the pool, which the
# coverage regression holds, and on two cores it could wait for minutes. The
# coverage regression and the proofs fill the slots that the chain leaves idle.
.PHONY: all chain coverage formal
all: chain coverage formal

# The mutants take the unmutated results of their tests from the test step,
# which ran on this same tree
chain:
	$(call run_step,lint,--output-sync=target,show)
	$(call run_step,test,--output-sync=target,show)
	$(call run_step,elab,--output-sync=target,show)
	$(call run_step,mutants,MUTANTS_BASELINE=build/test JOBS=$(MUTANT_JOBS),show)

coverage:
	$(call run_step,coverage,,)

formal:
	$(call run_step,formal,,)
