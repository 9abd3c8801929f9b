# Passau-LBIST build, lint, elaboration and tests
#
# make lint    Verilator -Wall, slang and Verible formatting on every shipped build
# make elab    Yosys reads the whole design and checks latches, loops and drivers
# make test    unit tests and the top-level tests of every build, with a closing pass/fail count
# make mutants the one-line RTL faults of the units listed in MUTANT_UNITS
# make formal  SymbiYosys proofs of the compactor, the hold latch and the pulse rules
# make synth   flow synthesis and slow-corner timing (needs FLOW_HOME)
# make pnr     layout with the OpenROAD flow and its sign-off checks (needs FLOW_HOME)
# make encode  top-up encoding measurement
# make equiv   eqy proof that the wrapped partition with test mode off is the functional one
# make tfcov   transition-fault coverage of the demonstrator, ES against LOC
# make coverage line and branch coverage of the RTL and the test plan's cover points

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
BUILD_PARAMS = -GHOLD_LATCH_EN=$${build:0:1} -GDECOMP_EN=$${build:1:1} -GMASK_EN=$${build:2:1}

VERILATOR_SIM_FLAGS := --binary --timing --assert -Wno-fatal --x-assign unique --x-initial unique \
	--build-jobs $(JOBS) -O2

# C++ optimisation of the fast model code. A unit test runs for seconds, so its build is left
# unoptimised. The top-level testbench runs a few hundred tests, and -O1 compiles faster than
# Verilator's default -Os while its runs are no slower.
UNIT_OPT ?= -O0
TB_OPT ?= -O1

# Verilator merges its C++ into one file per build job. A unit build keeps the files apart, so
# that a mutant recompiles only the file its change lands in and takes the rest from the compiler
# cache.
UNIT_FLAGS := $(VERILATOR_SIM_FLAGS) --output-groups 0 -MAKEFLAGS OPT_FAST=$(UNIT_OPT)

# Jobs that lint, elab and test run side by side. A Verilator build inside them takes its compile
# jobs from the same pool, and JOBS only counts for a build made on its own.
TEST_JOBS ?= 4
PARALLEL := --no-print-directory --output-sync=target -j $(TEST_JOBS)

# Compiler cache for the Verilator C++ builds, used when installed
OBJCACHE ?= $(notdir $(shell command -v ccache))
export OBJCACHE

.PHONY: all lint lint-format elab test venv demo-netlist mutants mutants-run synth encode tfcov \
	tfcov-sample coverage clean

all: lint elab test

# Python environment for the demonstrator oracle and the table script
$(VENV)/.stamp: dv/requirements.txt
	rm -rf $(VENV)
	$(PYTHON_HOST) -m venv $(VENV)
	$(VENV)/bin/pip install --quiet --no-deps -r dv/requirements.txt
	touch $@

venv: $(VENV)/.stamp

# Lint, one job per build and per cell top
CELL_TOPS := pl_lbist_scan_reg pl_lbist_scan_cell pl_lbist_dist_pipe pl_lbist_clk_gate
LATCH_CELL_TOPS := pl_lbist_scan_reg pl_lbist_scan_cell

lint:
	@$(MAKE) $(PARALLEL) -k $(addprefix lint-build-,$(BUILDS)) \
	  $(foreach top,$(CELL_TOPS),lint-cell-$(top)-0 lint-cell-$(top)-1) lint-format \
	  && echo "lint passed" || { echo "lint FAILED"; exit 1; }

lint-build-%:
	@build=$*; params="$(BUILD_PARAMS)"; \
	  echo "lint verilator build $$build"; \
	  $(VERILATOR) --lint-only -Wall -f $(BLOCK_F) --top-module pl_lbist_top $$params || exit 1; \
	  echo "lint slang build $$build"; \
	  $(SLANG) -q -f $(BLOCK_F) --top pl_lbist_top $$(echo $$params | sed 's/-G/-G /g')

# The latch parameter only exists on the scan cell and register, so the other tops run once
lint-cell-%:
	@top=$(basename $(subst -,.,$*)); latch=$(subst .,,$(suffix $(subst -,.,$*))); \
	  params=""; \
	  if [ -n "$(filter $(basename $(subst -,.,$*)),$(LATCH_CELL_TOPS))" ]; then \
	    params="-GHOLD_LATCH_EN=$$latch"; \
	  elif [ $$latch = 1 ]; then exit 0; fi; \
	  echo "lint cells $$top $$params"; \
	  $(VERILATOR) --lint-only -Wall -f $(CELLS_F) --top-module $$top $$params || exit 1; \
	  $(SLANG) -q -f $(CELLS_F) --top $$top $$(echo $$params | sed 's/-G/-G /g')

lint-format:
	@echo "format check"; $(VERIBLE_FORMAT) --verify --inplace $(RTL_SV)

# Elaboration checks, one job per build
elab:
	@mkdir -p $(BUILD)/elab
	@$(MAKE) $(PARALLEL) -k $(addprefix elab-build-,$(BUILDS)) \
	  && echo "elab passed" || { echo "elab FAILED"; exit 1; }

elab-build-%:
	@mkdir -p $(BUILD)/elab
	@echo "elab build $*"; build=$*; \
	  HOLD_LATCH_EN=$${build:0:1} DECOMP_EN=$${build:1:1} MASK_EN=$${build:2:1} \
	    $(YOSYS) -q -l $(BUILD)/elab/block_$*.log -c scripts/elab.tcl

# Unit tests: dv/unit/<name>/tb_<name>.sv with its file list. The + on a Verilator line hands
# the job slots of make -j to Verilator's own make. Note that make -n still runs such a line.
unit-%:
	@mkdir -p $(BUILD)/unit/$*
	+@$(VERILATOR) $(UNIT_FLAGS) --top-module tb_$* -f dv/unit/$*/files.f \
	  -Mdir $(BUILD)/unit/$* -o Vtb_$* > $(BUILD)/unit/$*/build.log 2>&1 \
	  || { tail -40 $(BUILD)/unit/$*/build.log; echo "unit $* FAILED (build)"; exit 1; }
	@cd $(BUILD)/unit/$* && ./Vtb_$* +verilator+rand+reset+2 +verilator+seed+1 $(UNIT_ARGS) \
	  > run.log 2>&1; rc=$$?; tail -5 run.log; \
	  if [ $$rc -eq 0 ] && grep -q '^TEST PASSED' run.log; then echo "unit $* passed"; \
	  else echo "unit $* FAILED (exit $$rc)"; exit 1; fi

include dv/tests.mk
include dv/formal/formal.mk
include dv/formal/equiv/equiv.mk
include syn/synth.mk
include syn/pnr.mk
include dv/coverage.mk

# One-line RTL faults of the units whose own tests pass. The script's unit builds take their
# compile jobs from the pool of the inner make.
MUTANT_UNITS ?= cells regs seq clkctl prpg mask compactor
MUTANT_JOBS ?= 4
mutants:
	@$(MAKE) --no-print-directory -j $(MUTANT_JOBS) mutants-run

mutants-run:
	+scripts/run_mutants.sh -w $(BUILD)/mutants -j $(MUTANT_JOBS) $(MUTANT_UNITS)

clean:
	rm -rf $(BUILD)
