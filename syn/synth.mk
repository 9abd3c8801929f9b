# make synth: flow synthesis of the whole block and its timing at the slow corner

SYN_WORK := $(abspath $(BUILD)/syn)
SYN_CORES ?= 2
SYN_FLOW := $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(SYN_WORK) NUM_CORES=$(SYN_CORES)
SYN_REPORTS := $(SYN_WORK)/reports/asap7/pl_lbist/base

.PHONY: synth
synth:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME must name the OpenROAD flow folder"; exit 1; }
	@mkdir -p $(SYN_WORK)
	TMPDIR=/tmp $(SYN_FLOW) synth
	TMPDIR=/tmp $(SYN_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/timing.tcl RUN_LOG_NAME_STEM=syn_timing
	$(PYTHON_HOST) scripts/syn_report.py $(SYN_REPORTS)
