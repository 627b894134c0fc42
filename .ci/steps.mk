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

# Start the lint, test, elab and mutant chain first, then the coverage
# regression and the proofs, which fill the slots that the chain leaves idle
.PHONY: all lint test elab mutants coverage formal
all: mutants coverage formal

lint:
	$(call run_step,lint,--output-sync=target,show)

test: lint
	$(call run_step,test,--output-sync=target,show)

elab: test
	$(call run_step,elab,--output-sync=target,show)

# The mutants take the unmutated results of their tests from the test step,
# which ran on this same tree
mutants: elab
	$(call run_step,mutants,MUTANTS_BASELINE=build/test JOBS=$(MUTANT_JOBS),show)

coverage:
	$(call run_step,coverage,,)

formal:
	$(call run_step,formal,,)
