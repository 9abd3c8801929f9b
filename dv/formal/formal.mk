# Formal proofs of the compactor detection rule, hold-latch opacity and the pulse rules

FORMAL_DIR := dv/formal
FORMAL_BUILD := $(BUILD)/formal

# sby file and task; a task ending in _prove must be proved, _bmc must reach its depth and
# _cover must reach every cover point
FORMAL_TASKS := \
	cells:latch_prove cells:plain_prove cells:latch_cover cells:plain_cover \
	compactor:detect_prove compactor:masked_prove compactor:detect_cover compactor:masked_cover \
	clkctl:loc_bmc clkctl:los_bmc clkctl:es_bmc

.PHONY: formal formal-planted

# Tasks run side by side; the three clock-controller runs take most of the time
FORMAL_JOBS ?= 4

formal:
	@mkdir -p $(FORMAL_BUILD)
	@for run in $(FORMAL_TASKS); do echo $$run; done \
	  | xargs -P $(FORMAL_JOBS) -I{} sh -c 'run={}; file=$${run%%:*}; task=$${run#*:}; \
	    $(FORMAL_DIR)/run_formal.sh $(FORMAL_DIR)/$$file.sby $$task $(FORMAL_BUILD)/$$file/$$task \
	    > $(FORMAL_BUILD)/$$file.$$task.result 2>&1; rc=$$?; cat $(FORMAL_BUILD)/$$file.$$task.result; \
	    exit $$rc'; \
	if [ $$? -eq 0 ]; then echo "formal passed"; else echo "formal FAILED"; exit 1; fi

# Every planted bug must make its proof fail
formal-planted:
	@$(FORMAL_DIR)/run_planted.sh $(abspath $(FORMAL_BUILD))/planted \
	  && echo "formal-planted passed" || { echo "formal-planted FAILED"; exit 1; }
