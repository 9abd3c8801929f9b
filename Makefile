# Passau-LBIST build, lint, elaboration and tests
#
# make lint    Verilator -Wall, slang and Verible formatting on every shipped build
# make elab    Yosys reads the whole design and checks latches, loops and drivers
# make test    unit tests and the top-level tests of every build, with a closing pass/fail count
# make ci      every CI target, formal beside the rest, and the closing count over all of them
# make mutants the one-line RTL faults of the units listed in MUTANT_UNITS
# make formal  SymbiYosys proofs of the compactor, the hold latch and the pulse rules
# make synth   flow synthesis and slow-corner timing (needs FLOW_HOME)
# make pnr     layout with the OpenROAD flow and its sign-off checks (needs FLOW_HOME)
# make encode  top-up encoding measurement
# make equiv   eqy proof that the wrapped partition with test mode off is the functional one
# make tfcov   transition-fault coverage of the demonstrator, ES against LOC
# make coverage line and branch coverage of the RTL and the test plan's cover points
# make psn-...  the same checks of the Passau scan network, listed in psn/psn.mk

SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c
.DEFAULT_GOAL := all

BUILD ?= build
JOBS ?= 2
PYTHON_HOST ?= /usr/bin/python3
VENV := .venv
PYTHON := $(VENV)/bin/python

VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
VERIBLE_FORMAT ?= verible-verilog-format

export TMPDIR ?= /tmp

BLOCK_F := rtl/pl_lbist.f
CELLS_F := rtl/pl_lbist_cells.f
RTL_SV := $(shell find rtl -name '*.sv' | sort)

# Build options as three digits: HOLD_LATCH_EN DECOMP_EN MASK_EN
BUILDS := 111 011 101 110 001 010 100 000

# The default build with the distribution pipelines at their limits, SE_PIPE_STAGES and
# HU_PIPE_STAGES after the p
PIPE_BUILDS := 111_p14 111_p41

# Parameters of a build name, for example 111_p14
digits = $(strip $(subst 0,0 ,$(subst 1,1 ,$(subst 2,2 ,$(subst 3,3 ,$(subst 4,4 ,$(1)))))))
build_options = $(call digits,$(firstword $(subst _, ,$(1))))
build_pipes = $(call digits,$(patsubst p%,%,$(word 2,$(subst _, ,$(1)))))
build_params = -GHOLD_LATCH_EN=$(word 1,$(call build_options,$(1))) \
  -GDECOMP_EN=$(word 2,$(call build_options,$(1))) -GMASK_EN=$(word 3,$(call build_options,$(1))) \
  $(if $(call build_pipes,$(1)),-GSE_PIPE_STAGES=$(word 1,$(call build_pipes,$(1))) \
  -GHU_PIPE_STAGES=$(word 2,$(call build_pipes,$(1))))

VERILATOR_SIM_FLAGS := --binary --timing --assert -Wno-fatal --x-assign unique --x-initial unique \
	--build-jobs $(JOBS) -O2

# C++ optimisation of the fast model code. A unit test runs for seconds, so its build is left
# unoptimised. A top-level run spends most of its time in the oracle, and with -Og its simulation
# is as fast as with -O1 while tb_top compiles in about 40% less CPU time. -O0 would compile faster
# again, but its runs simulate about five times slower.
UNIT_OPT ?= -O0
TB_OPT ?= -Og

# GCC's time on a function grows faster than its length, and tb_top has functions of over ten
# thousand lines (the assertion sampling of the scan cells), so Verilator splits them.
TB_FLAGS := --output-split-cfuncs 1000

# Verilator merges its C++ into one file per build job. A unit build keeps the files apart, so
# that a mutant recompiles only the file its change lands in and takes the rest from the compiler
# cache.
#
# Verilator unrolls a loop body of up to 30,000 statements by default, and unrolling the sequencer
# testbench's loops took two thirds of its Verilator time and a third more C++. A mutant run spends
# more time in Verilator than in the compiler, so unit builds keep the larger loops rolled.
UNIT_FLAGS := $(VERILATOR_SIM_FLAGS) --output-groups 0 --unroll-stmts 1000 \
  -MAKEFLAGS OPT_FAST=$(UNIT_OPT)

# A unit test's build also counts line coverage, so that make coverage takes its unit runs from
# make test as it takes the top-level runs. It used to build and run every unit test a second
# time. Mutant runs keep the counters too, so that their builds find make test's objects in the
# compiler cache.
UNIT_COVERAGE ?= 1
UNIT_COV_FLAGS = $(if $(filter 1,$(UNIT_COVERAGE)),$(COV_FLAGS))

# Jobs that lint, elab and test run side by side. A Verilator build inside them takes its compile
# jobs from the same pool, and JOBS only counts for a build made on its own.
TEST_JOBS ?= 4
PARALLEL := --no-print-directory --output-sync=target -j $(TEST_JOBS)

# Compiler cache for the Verilator C++ builds, used when installed
OBJCACHE ?= $(notdir $(shell command -v ccache))
export OBJCACHE

.PHONY: all lint lint-format elab test venv demo-netlist mutants mutants-run synth encode tfcov \
	tfcov-sample coverage ci ci-summary clean

all: lint elab test

# Python environment for the demonstrator oracle and the table script
$(VENV)/.stamp: dv/requirements.txt
	rm -rf $(VENV)
	$(PYTHON_HOST) -m venv $(VENV)
	$(VENV)/bin/pip install --quiet --no-deps -r dv/requirements.txt
	touch $@

venv: $(VENV)/.stamp

# Results of the CI targets, a line "pass NAME" or "fail NAME" per check
RESULTS_DIR := $(BUILD)/results
LOG_DIR := $(BUILD)/logs

# Runs check $(1) in its own make and appends its result to file $(2)
define record_in
@mkdir -p $(LOG_DIR); $(MAKE) --no-print-directory $(1) > $(LOG_DIR)/$(1).txt 2>&1 \
  && echo "pass $(1)" >> $(2) || { echo "fail $(1)" >> $(2); tail -20 $(LOG_DIR)/$(1).txt; }; \
  tail -1 $(LOG_DIR)/$(1).txt
endef

# Closing count of results file $(1) over the checks $(2) of target $(3), whose logs are in $(4)
# or else in LOG_DIR. A check without a line did not run, and gets a fail line. Only failures
# missing from dv/known_failures.txt fail it.
define summarize
@passed=0; failed=0; unexpected=0; \
  for name in $(2); do \
    if grep -qx "pass $$name" $(1); then passed=$$((passed + 1)); continue; fi; \
    failed=$$((failed + 1)); \
    if grep -qx "fail $$name" $(1); then why="log $(or $(4),$(LOG_DIR)/$$name.txt)"; \
    else why="did not run"; echo "fail $$name" >> $(1); fi; \
    if grep -qx "$$name" dv/known_failures.txt; then echo "known failure: $$name ($$why)"; \
    else echo "unexpected failure: $$name ($$why)"; unexpected=$$((unexpected + 1)); fi; \
  done; \
  echo "$(3): $$passed passed, $$failed failed"; \
  [ $$unexpected -eq 0 ]
endef

# Lint, one job per build and per cell top; only the scan cell and register have the latch
# parameter
CELL_TOPS := pl_lbist_scan_reg pl_lbist_scan_cell pl_lbist_dist_pipe pl_lbist_clk_gate
LATCH_CELL_TOPS := pl_lbist_scan_reg pl_lbist_scan_cell
LINT_CHECKS := $(addprefix lint-build-,$(BUILDS) $(PIPE_BUILDS)) \
  $(foreach top,$(CELL_TOPS),lint-cell-$(top)-0) \
  $(foreach top,$(LATCH_CELL_TOPS),lint-cell-$(top)-1) lint-format

lint:
	@mkdir -p $(RESULTS_DIR); rm -f $(RESULTS_DIR)/lint.txt; touch $(RESULTS_DIR)/lint.txt
	@$(MAKE) $(PARALLEL) -k $(addprefix record-lint-,$(LINT_CHECKS)) || true
	$(call summarize,$(RESULTS_DIR)/lint.txt,$(LINT_CHECKS),lint)

record-lint-%:
	$(call record_in,$*,$(RESULTS_DIR)/lint.txt)

lint-build-%:
	@params="$(call build_params,$*)"; \
	  echo "lint verilator build $* $$params" && \
	  $(VERILATOR) --lint-only -Wall -f $(BLOCK_F) --top-module pl_lbist_top $$params && \
	  echo "lint slang build $*" && \
	  $(SLANG) -q -f $(BLOCK_F) --top pl_lbist_top $$(echo $$params | sed 's/-G/-G /g') && \
	  echo "lint build $* clean"

lint-cell-%:
	@top=$(basename $(subst -,.,$*)); latch=$(subst .,,$(suffix $(subst -,.,$*))); \
	  params=""; \
	  if [ -n "$(filter $(basename $(subst -,.,$*)),$(LATCH_CELL_TOPS))" ]; then \
	    params="-GHOLD_LATCH_EN=$$latch"; fi; \
	  echo "lint cells $$top $$params" && \
	  $(VERILATOR) --lint-only -Wall -f $(CELLS_F) --top-module $$top $$params && \
	  $(SLANG) -q -f $(CELLS_F) --top $$top $$(echo $$params | sed 's/-G/-G /g') && \
	  echo "lint cells $$top $$params clean"

lint-format:
	@echo "format check" && $(VERIBLE_FORMAT) --verify --inplace $(RTL_SV) && echo "format clean"

# Elaboration checks, one job per build
ELAB_CHECKS := $(addprefix elab-build-,$(BUILDS) $(PIPE_BUILDS))

elab:
	@mkdir -p $(BUILD)/elab $(RESULTS_DIR)
	@rm -f $(RESULTS_DIR)/elab.txt; touch $(RESULTS_DIR)/elab.txt
	@$(MAKE) $(PARALLEL) -k $(addprefix record-elab-,$(ELAB_CHECKS)) || true
	$(call summarize,$(RESULTS_DIR)/elab.txt,$(ELAB_CHECKS),elab)

record-elab-%:
	$(call record_in,$*,$(RESULTS_DIR)/elab.txt)

elab-build-%:
	@mkdir -p $(BUILD)/elab; echo "elab build $*"; \
	  HOLD_LATCH_EN=$(word 1,$(call build_options,$*)) DECOMP_EN=$(word 2,$(call build_options,$*)) \
	  MASK_EN=$(word 3,$(call build_options,$*)) \
	  SE_PIPE_STAGES=$(or $(word 1,$(call build_pipes,$*)),2) \
	  HU_PIPE_STAGES=$(or $(word 2,$(call build_pipes,$*)),2) \
	    $(YOSYS) -q -l $(BUILD)/elab/block_$*.log -c scripts/elab.tcl && echo "elab build $* clean"

# Unit tests: dv/unit/<name>/tb_<name>.sv with its file list. The + on a Verilator line hands
# the job slots of make -j to Verilator's own make. Note that make -n still runs such a line.
unit-%:
	@mkdir -p $(BUILD)/unit/$*
	+@$(VERILATOR) $(UNIT_FLAGS) $(UNIT_COV_FLAGS) --top-module tb_$* -f dv/unit/$*/files.f \
	  -Mdir $(BUILD)/unit/$* -o Vtb_$* > $(BUILD)/unit/$*/build.log 2>&1 \
	  || { tail -40 $(BUILD)/unit/$*/build.log; echo "unit $* FAILED (build)"; exit 1; }
	@cd $(BUILD)/unit/$* && rm -f coverage.dat && ./Vtb_$* +verilator+rand+reset+2 \
	  +verilator+seed+1 $(UNIT_ARGS) > run.log 2>&1; rc=$$?; tail -5 run.log; \
	  if [ $$rc -eq 0 ] && grep -q '^TEST PASSED' run.log; then echo "unit $* passed"; \
	  else echo "unit $* FAILED (exit $$rc)"; exit 1; fi

include dv/tests.mk
include dv/formal/formal.mk
include dv/formal/equiv/equiv.mk
include syn/synth.mk
include syn/pnr.mk
include dv/coverage.mk
include psn/psn.mk

# One-line RTL faults of the units whose own tests pass. The script's unit builds take their
# compile jobs from the pool of the inner make. A row passes when it is killed, or survives with
# its waiver; any other outcome, a build error included, and a row with no outcome fail.
MUTANT_UNITS ?= cells regs seq clkctl prpg mask compactor
MUTANT_JOBS ?= 4
MUTANT_WORK := $(BUILD)/mutants
MUTANT_CHECKS = $(or $(addprefix mutant-,$(shell $(PYTHON_HOST) scripts/mutants.py \
  --table dv/mutants/mutants.tsv rows $(MUTANT_UNITS) | cut -f1)),mutant-table)

mutants:
	@mkdir -p $(RESULTS_DIR); rm -f $(RESULTS_DIR)/mutants.txt $(MUTANT_WORK)/results.tsv
	@$(MAKE) --no-print-directory -j $(MUTANT_JOBS) mutants-run || true
	@for check in $(filter mutant-M%,$(MUTANT_CHECKS)); do \
	    result=$$(awk -F'\t' -v id=$${check#mutant-} '$$1 == id { print $$5 }' \
	      $(MUTANT_WORK)/results.tsv 2>/dev/null); \
	    case "$$result" in \
	      killed | proved | waived) echo "pass $$check" ;; \
	      *) echo "fail $$check" ;; \
	    esac; \
	  done >> $(RESULTS_DIR)/mutants.txt
	$(call summarize,$(RESULTS_DIR)/mutants.txt,$(MUTANT_CHECKS),mutants)

mutants-run:
	+scripts/run_mutants.sh -w $(MUTANT_WORK) -j $(MUTANT_JOBS) $(MUTANT_UNITS)

# The CI run. Formal tasks are single-threaded, so formal runs beside the other targets with
# its own FORMAL_JOBS, while lint, elab, test, coverage and mutants share TEST_JOBS one after the
# other. Every target runs even when an earlier one fails, and the closing line counts them all.
CI_SEQUENCE ?= lint elab test coverage mutants psn-lint psn-elab psn-test psn-mutants
CI_BESIDE ?= formal psn-formal
CI_JOBS ?= $(TEST_JOBS)

ci: $(VENV)/.stamp
	@mkdir -p $(RESULTS_DIR) $(LOG_DIR); touch $(RESULTS_DIR)/.ci_start
	@start=$$(date +%s); \
	  ( for target in $(CI_BESIDE); do \
	      $(MAKE) --no-print-directory $$target FORMAL_JOBS=$(FORMAL_JOBS) \
	        > $(LOG_DIR)/$$target.txt 2>&1; \
	      echo "$$target ended after $$(( $$(date +%s) - start )) s"; \
	    done ) & beside=$$!; \
	  for target in $(CI_SEQUENCE); do \
	    echo "== $$target"; \
	    jobs=; [ $$target = coverage ] && jobs="-j $(CI_JOBS)"; \
	    $(MAKE) --no-print-directory $$jobs $$target TEST_JOBS=$(CI_JOBS) MUTANT_JOBS=$(CI_JOBS) \
	      COV_JOBS=$(CI_JOBS) || true; \
	    echo "$$target ended after $$(( $$(date +%s) - start )) s"; \
	  done; \
	  wait $$beside; \
	  for target in $(CI_BESIDE); do echo "== $$target"; tail -20 $(LOG_DIR)/$$target.txt; done
	@$(MAKE) --no-print-directory ci-summary CI_SINCE=$(RESULTS_DIR)/.ci_start \
	  CI_TARGETS="$(CI_SEQUENCE) $(CI_BESIDE)"

# Closing count of a CI run over the results files of the targets it ran. A target without a
# results file, or with one older than CI_SINCE (a file touched when the run began), counts as one
# failure, and so does any line that is not "pass NAME" or "fail NAME".
CI_TARGETS ?= $(CI_SEQUENCE) $(CI_BESIDE)
CI_SINCE ?=

ci-summary:
	@passed=0; failed=0; unexpected=0; \
	  for target in $(CI_TARGETS); do \
	    case $$target in \
	      test) file=$(RESULTS) ;; \
	      *) file=$(RESULTS_DIR)/$$target.txt ;; \
	    esac; \
	    if [ ! -s $$file ] || { [ -n "$(CI_SINCE)" ] && [ ! $$file -nt "$(CI_SINCE)" ]; }; then \
	      echo "$$target: no results file from this run ($$file)"; \
	      failed=$$((failed + 1)); unexpected=$$((unexpected + 1)); continue; \
	    fi; \
	    target_passed=0; target_failed=0; \
	    while read -r verdict name rest; do \
	      if [ "$$verdict" = pass ] && [ -n "$$name" ] && [ -z "$$rest" ]; then \
	        target_passed=$$((target_passed + 1)); continue; \
	      fi; \
	      target_failed=$$((target_failed + 1)); \
	      if [ "$$verdict" = fail ] && [ -n "$$name" ] && [ -z "$$rest" ]; then \
	        grep -qx "$$name" dv/known_failures.txt && continue; \
	        echo "$$target: failed $$name"; \
	      else \
	        echo "$$target: unparsed line '$$verdict $$name $$rest'"; \
	      fi; \
	      unexpected=$$((unexpected + 1)); \
	    done < $$file; \
	    echo "$$target: $$target_passed passed, $$target_failed failed"; \
	    passed=$$((passed + target_passed)); failed=$$((failed + target_failed)); \
	  done; \
	  echo "$$passed passed, $$failed failed"; \
	  [ $$unexpected -eq 0 ]

clean:
	rm -rf $(BUILD)
