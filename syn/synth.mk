# make synth: flow synthesis of the whole block and its timing at the slow corner

SYN_WORK := $(abspath $(BUILD)/syn)
SYN_CORES ?= 2
SYN_FLOW := $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(SYN_WORK) NUM_CORES=$(SYN_CORES)
SYN_REPORTS := $(SYN_WORK)/reports/asap7/pl_lbist/base

# The sign-off script closes its summary with a verdict line, and a summary without one is a
# script that stopped early.
define signoff
TMPDIR=/tmp SIGNOFF_STAGE=$(2) $(1) run RUN_SCRIPT=$(CURDIR)/syn/signoff.tcl \
  RUN_LOG_NAME_STEM=signoff_$(2) > $(3)/signoff_$(2).log 2>&1 \
  || { tail -20 $(3)/signoff_$(2).log; echo "signoff $(2) FAILED (script)"; exit 1; }
@cat $(4)/signoff_$(2).rpt
@grep -qx "signoff $(2) passed" $(4)/signoff_$(2).rpt
endef

.PHONY: synth
synth:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME must name the OpenROAD flow folder"; exit 1; }
	@mkdir -p $(SYN_WORK)
	TMPDIR=/tmp $(SYN_FLOW) synth
	$(call signoff,$(SYN_FLOW),synth,$(SYN_WORK),$(SYN_REPORTS))
