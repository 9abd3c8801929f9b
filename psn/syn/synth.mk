# make psn-synth: flow synthesis and slow-corner timing of the host and the scan node

PSN_SYN_WORK := $(abspath $(BUILD)/psn/syn)
PSN_SYN_TOPS := psn_host_top psn_scan_node
PSN_SYN_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(CURDIR)/psn/syn/config.mk WORK_HOME=$(PSN_SYN_WORK)/$(1) NUM_CORES=$(SYN_CORES) \
	PSN_TOP=$(1)

.PHONY: psn-synth $(addprefix psn-synth-,$(PSN_SYN_TOPS))

psn-synth: $(addprefix psn-synth-,$(PSN_SYN_TOPS))

$(addprefix psn-synth-,$(PSN_SYN_TOPS)): psn-synth-%:
	@test -n "$(FLOW_HOME)" || { echo "psn-synth: FLOW_HOME must name the OpenROAD flow folder"; exit 1; }
	@mkdir -p $(PSN_SYN_WORK)/$*
	TMPDIR=/tmp $(call PSN_SYN_FLOW,$*) synth
	$(call signoff,$(call PSN_SYN_FLOW,$*),synth,$(PSN_SYN_WORK)/$*,$(PSN_SYN_WORK)/$*/reports/asap7/$*/base)
