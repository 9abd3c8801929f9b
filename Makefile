# Passau-LBIST build, lint, elaboration and tests
#
# make lint    Verilator -Wall, slang and Verible formatting on every shipped build
# make elab    Yosys reads the whole design and checks latches, loops and drivers
# make test    unit tests and top-level tests, with a closing pass/fail count
# make mutants the one-line RTL faults of the units listed in MUTANT_UNITS
# make formal  SymbiYosys proofs of the compactor, the hold latch and the pulse rules
# make synth   flow synthesis and slow-corner timing (needs FLOW_HOME)
# make encode  top-up encoding measurement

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

.PHONY: all lint elab test venv demo-netlist mutants synth encode clean unit-% top-%

all: lint elab test

# Python environment for the demonstrator oracle and the table script
$(VENV)/.stamp: dv/requirements.txt
	rm -rf $(VENV)
	$(PYTHON_HOST) -m venv $(VENV)
	$(VENV)/bin/pip install --quiet --no-deps -r dv/requirements.txt
	touch $@

venv: $(VENV)/.stamp

# Lint
lint:
	@set -e; for build in $(BUILDS); do \
	  params="$(BUILD_PARAMS)"; \
	  echo "lint verilator build $$build"; \
	  $(VERILATOR) --lint-only -Wall -f $(BLOCK_F) --top-module pl_lbist_top $$params; \
	  echo "lint slang build $$build"; \
	  $(SLANG) -q -f $(BLOCK_F) --top pl_lbist_top $$(echo $$params | sed 's/-G/-G /g'); \
	done
	@set -e; for top in pl_lbist_scan_reg pl_lbist_scan_cell pl_lbist_dist_pipe pl_lbist_clk_gate; do \
	  for latch in 0 1; do \
	    params=""; [ $$top = pl_lbist_scan_reg -o $$top = pl_lbist_scan_cell ] && params="-GHOLD_LATCH_EN=$$latch"; \
	    echo "lint cells $$top $$params"; \
	    $(VERILATOR) --lint-only -Wall -f $(CELLS_F) --top-module $$top $$params; \
	    $(SLANG) -q -f $(CELLS_F) --top $$top $$(echo $$params | sed 's/-G/-G /g'); \
	  done; \
	done
	@echo "format check"; $(VERIBLE_FORMAT) --verify --inplace $(RTL_SV)
	@echo "lint passed"

# Elaboration checks
elab:
	@mkdir -p $(BUILD)/elab
	@set -e; for build in $(BUILDS); do \
	  echo "elab build $$build"; \
	  HOLD_LATCH_EN=$${build:0:1} DECOMP_EN=$${build:1:1} MASK_EN=$${build:2:1} \
	    $(YOSYS) -q -l $(BUILD)/elab/block_$$build.log -c scripts/elab.tcl; \
	done
	@echo "elab passed"

# Unit tests: dv/unit/<name>/tb_<name>.sv with its file list
unit-%:
	@mkdir -p $(BUILD)/unit/$*
	@$(VERILATOR) $(VERILATOR_SIM_FLAGS) --top-module tb_$* -f dv/unit/$*/files.f \
	  -Mdir $(BUILD)/unit/$* -o Vtb_$* > $(BUILD)/unit/$*/build.log 2>&1 \
	  || { tail -40 $(BUILD)/unit/$*/build.log; echo "unit $* FAILED (build)"; exit 1; }
	@cd $(BUILD)/unit/$* && ./Vtb_$* +verilator+rand+reset+2 +verilator+seed+1 $(UNIT_ARGS) \
	  > run.log 2>&1; rc=$$?; tail -5 run.log; \
	  if [ $$rc -eq 0 ] && grep -q '^TEST PASSED' run.log; then echo "unit $* passed"; \
	  else echo "unit $* FAILED (exit $$rc)"; exit 1; fi

include dv/tests.mk
include dv/formal/formal.mk
include syn/synth.mk

# One-line RTL faults of the units whose own tests pass
MUTANT_UNITS ?= cells seq clkctl prpg mask compactor
MUTANT_JOBS ?= 4
mutants:
	JOBS=1 scripts/run_mutants.sh -w $(BUILD)/mutants -j $(MUTANT_JOBS) $(MUTANT_UNITS)

clean:
	rm -rf $(BUILD)
