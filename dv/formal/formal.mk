# Formal proofs of the compactor detection rule, hold-latch opacity and the pulse rules

FORMAL_DIR := dv/formal
FORMAL_BUILD := $(BUILD)/formal
FORMAL_RESULTS := $(BUILD)/results/formal.txt

# sby file and task; a task ending in _prove must be proved, _bmc must reach its depth, _cover
# must reach every cover point and _reach must find its trace within its depth. The
# clock-controller runs take longest, so they start first.
FORMAL_TASKS := \
	clkctl:es_prove clkctl:los_prove clkctl:loc_prove \
	clkctl:es_pair_bmc clkctl:loc_pair_bmc clkctl:los_pair_bmc \
	clkctl:es_pair_reach clkctl:loc_pair_reach clkctl:los_pair_reach \
	cells:latch_prove cells:plain_prove cells:latch_cover cells:plain_cover \
	compactor:detect_prove compactor:masked_prove compactor:detect_cover compactor:masked_cover

.PHONY: formal formal-planted

# One check name per task, as the results file spells it
FORMAL_CHECKS := $(foreach run,$(FORMAL_TASKS),formal-$(subst :,-,$(run)))

# Tasks run side by side, each on one core
FORMAL_JOBS ?= 3

# Every task leaves a pass or fail line; a task that never ran counts as failed
formal:
	@mkdir -p $(FORMAL_BUILD) $(dir $(FORMAL_RESULTS)); rm -f $(FORMAL_RESULTS); touch $(FORMAL_RESULTS)
	@for run in $(FORMAL_TASKS); do echo $$run; done \
	  | xargs -P $(FORMAL_JOBS) -I{} sh -c 'run={}; file=$${run%%:*}; task=$${run#*:}; \
	    $(FORMAL_DIR)/run_formal.sh $(FORMAL_DIR)/$$file.sby $$task $(FORMAL_BUILD)/$$file/$$task \
	    > $(FORMAL_BUILD)/$$file.$$task.result 2>&1; rc=$$?; cat $(FORMAL_BUILD)/$$file.$$task.result; \
	    if [ $$rc -eq 0 ]; then echo "pass formal-$$file-$$task" >> $(FORMAL_RESULTS); \
	    else echo "fail formal-$$file-$$task" >> $(FORMAL_RESULTS); fi' || true
	$(call summarize,$(FORMAL_RESULTS),$(FORMAL_CHECKS),formal,$(FORMAL_BUILD))

# Every planted bug must make its proof fail
formal-planted:
	@$(FORMAL_DIR)/run_planted.sh $(abspath $(FORMAL_BUILD))/planted \
	  && echo "formal-planted passed" || { echo "formal-planted FAILED"; exit 1; }
