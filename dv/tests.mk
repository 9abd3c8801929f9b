# Test lists for make test
#
# A test named in dv/known_failures.txt as make test names it (top-010-chan_refused.1, unit-seq)
# still runs and is reported, but does not fail the target.

UNIT_TESTS := cells regs tdr seq clkctl prpg compactor mask model demo formal

# Top-level tests as name.seed, all of them run on the default build 111
TOP_TESTS := loc_smoke.1 loc_random.1 loc_random.2 loc_random.3 mode_random.1 mode_random.2 \
  mode_random.3 rand_init.1 rand_init.2 \
  errors.1 errors_meet.1 errors_meet.2 busy_requests.1 reset_traffic.1 abort.1 r1_interval.1 r1_apply_x.1 \
  r9_loc.1 r9_los.1 r9_es.1 x_unmasked.1 checker_selftest.1 \
  chan_topup.1 chan_topup.2 chan_topup_cube.1 chan_masks.1 chan_masks.2 chan_scanout.1 \
  chan_refused.1 chan_abort.1 chan_prologue_abort.1 accept_all.1 \
  corner_abort_window.1 corner_abort_sweep.1 corner_los_d1.1 corner_stagger_disabled.1 \
  corner_settle_bounds.1 corner_overhead.1 corner_short_interval.1 corner_reset_capture.1 \
  corner_tm_exit.1 corner_abort_sweep.2 corner_overhead.2 \
  tdr_regs.1 tdr_apply_abort.1 tdr_coherent.1 tdr_resets.1 tdr_resets.2 tdr_overrun.1 \
  tdr_meet.1 tdr_meet.2 tdr_r7.1 tdr_r7.2 tdr_short_scans.1 tdr_hold_reset.1

# The other builds run the first seed of each test whose features they have. A test that needs a
# missing feature would only be refused at START, which chan_refused and accept_all check.
NEEDS_HOLD_LATCH := r9_es.1
NEEDS_DECOMP := chan_topup.1 chan_topup_cube.1 chan_scanout.1 chan_abort.1 chan_prologue_abort.1
NEEDS_DECOMP_MASK := chan_masks.1

# The abort sweep masks the demonstrator chains to stay short. Without a mask unit it runs at
# L 256 with the oracle behind each of its 800 runs per launch mode, which takes hours.
NEEDS_MASK := corner_abort_sweep.1

option = $(word $(2),$(subst 0,0 ,$(subst 1,1 ,$(1))))
top_tests_of = $(if $(filter 111,$(1)),$(TOP_TESTS),$(filter-out \
  $(if $(filter 0,$(call option,$(1),1)),$(NEEDS_HOLD_LATCH)) \
  $(if $(filter 0,$(call option,$(1),2)),$(NEEDS_DECOMP) $(NEEDS_DECOMP_MASK)) \
  $(if $(filter 0,$(call option,$(1),3)),$(NEEDS_DECOMP_MASK) $(NEEDS_MASK)), \
  $(filter %.1,$(TOP_TESTS))))

TB_SOURCES := $(RTL_SV) $(wildcard dv/tb/*.sv dv/tb/*.svh dv/tb/files.f dv/model/*.sv \
  dv/model/*.svh dv/demo/*.sv dv/demo/files.f)
DEMO_NETLIST := $(BUILD)/demo/pl_demo_logic_netlist.v

demo-netlist: $(DEMO_NETLIST)

$(DEMO_NETLIST): $(wildcard dv/demo/*.sv) dv/demo/demo_netlist.tcl dv/demo/demo_kyupy_cells.v \
  dv/demo/demo_oracle.py $(VENV)/.stamp
	@mkdir -p $(dir $@)
	$(YOSYS) -q -l $(BUILD)/demo/netlist.log -c dv/demo/demo_netlist.tcl -- $(dir $@)
	$(PYTHON) dv/demo/demo_oracle.py --netlist $@ --prepare

unit-demo: $(DEMO_NETLIST)
unit-demo: UNIT_ARGS = +ROOT=$(CURDIR) +PYTHON=$(CURDIR)/$(PYTHON) +NETLIST=$(CURDIR)/$(DEMO_NETLIST)

# Top-level testbench of one build, in $(BUILD)/tb_<build>
$(BUILD)/tb_%/Vtb_top: $(TB_SOURCES)
	@mkdir -p $(@D)
	+@build=$*; $(VERILATOR) $(VERILATOR_SIM_FLAGS) -MAKEFLAGS OPT_FAST=$(TB_OPT) \
	  --top-module tb_top -f dv/tb/files.f $(BUILD_PARAMS) -Mdir $(@D) -o Vtb_top \
	  > $(@D)/build.log 2>&1 \
	  || { tail -40 $(@D)/build.log; echo "tb_top build $* FAILED (build)"; exit 1; }

# One top-level test: $(1) is the build, $(2) the name.seed
define run_top
@build=$(1); name=$(word 1,$(subst ., ,$(2))); seed=$(word 2,$(subst ., ,$(2))); \
  seed=$${seed:-1}; run=$(BUILD)/tb_$$build/run/$$name.$$seed; \
  mkdir -p $$run; \
  cd $$run && $(CURDIR)/$(BUILD)/tb_$$build/Vtb_top +verilator+rand+reset+2 \
  +verilator+seed+$$seed +TEST=$$name +SEED=$$seed +ROOT=$(CURDIR) \
  +PYTHON=$(CURDIR)/$(PYTHON) +NETLIST=$(CURDIR)/$(DEMO_NETLIST) > run.log 2>&1; rc=$$?; \
  tail -3 run.log; \
  if [ $$rc -eq 0 ] && grep -q '^TEST PASSED' run.log; then \
    echo "top $$name seed $$seed build $$build passed"; \
  else echo "top $$name seed $$seed build $$build FAILED (exit $$rc)"; exit 1; fi
endef

# make top-NAME.SEED runs the default build, make top-BUILD-NAME.SEED any other
top-%: $(BUILD)/tb_111/Vtb_top $(DEMO_NETLIST) $(VENV)/.stamp
	$(call run_top,111,$*)

define top_rules
top-$(1)-%: $(BUILD)/tb_$(1)/Vtb_top $(DEMO_NETLIST) $(VENV)/.stamp
	$$(call run_top,$(1),$$*)

check-top-$(1)-%: $(BUILD)/tb_$(1)/Vtb_top $(DEMO_NETLIST) $(VENV)/.stamp
	$$(call record,top-$(1)-$$*)
endef
$(foreach build,$(BUILDS),$(eval $(call top_rules,$(build))))

# Top-up encoding target of the requirements
ENCODE_ARGS ?=
encode: $(VENV)/.stamp
	$(PYTHON) scripts/encode_cubes.py --self-test
	$(PYTHON) scripts/encode_cubes.py $(ENCODE_ARGS)

# Transition-fault coverage target of the requirements, ES against LOC at 16,384 patterns. The
# pattern generator is first checked against the model's scan-in of two top-level runs.
TFCOV_RUNS := $(BUILD)/tb_111/run/r9_es.1 $(BUILD)/tb_111/run/r9_loc.1
TFCOV_SAMPLE ?= 10000

tfcov: $(DEMO_NETLIST) $(VENV)/.stamp top-r9_es.1 top-r9_loc.1
	$(PYTHON) scripts/tf_coverage.py --netlist $(DEMO_NETLIST) $(addprefix --check-run ,$(TFCOV_RUNS))

# make test measures a random sample of the faults, after the two runs it checks against
tfcov-sample: $(DEMO_NETLIST) $(VENV)/.stamp
	$(PYTHON) scripts/tf_coverage.py --netlist $(DEMO_NETLIST) --sample $(TFCOV_SAMPLE) \
	  $(addprefix --check-run ,$(TFCOV_RUNS))

check-tfcov-sample: $(DEMO_NETLIST) check-top-111-r9_es.1 check-top-111-r9_loc.1

# Runs one test in its own make and appends its result
define record
@$(MAKE) --no-print-directory $(1) > $(BUILD)/log_$(1).txt 2>&1 \
  && echo "pass $(1)" >> $(RESULTS) || echo "fail $(1)" >> $(RESULTS); \
  tail -1 $(BUILD)/log_$(1).txt
endef

check-unit-demo: $(DEMO_NETLIST)

check-%: $(VENV)/.stamp
	$(call record,$*)

# Every test of every build runs, TEST_JOBS jobs at a time. The eight testbench builds and the
# sequencer's unit test take longest, so they start first. A test that never ran counts as failed.
RESULTS := $(BUILD)/test_results.txt
TEST_NAMES := $(addprefix unit-,$(UNIT_TESTS)) encode tfcov-sample \
  $(foreach build,$(BUILDS),$(addprefix top-$(build)-,$(call top_tests_of,$(build))))

test: $(VENV)/.stamp
	@mkdir -p $(BUILD); rm -f $(RESULTS); touch $(RESULTS)
	@$(MAKE) $(PARALLEL) -k $(foreach build,$(BUILDS),$(BUILD)/tb_$(build)/Vtb_top) \
	  $(addprefix check-,$(filter unit-seq,$(TEST_NAMES)) $(filter-out unit-seq,$(TEST_NAMES))) \
	  || true
	@passed=0; failed=0; unexpected=0; \
	for name in $(TEST_NAMES); do \
	  if grep -qx "pass $$name" $(RESULTS); then passed=$$((passed + 1)); continue; fi; \
	  failed=$$((failed + 1)); \
	  grep -qx "fail $$name" $(RESULTS) && why="log $(BUILD)/log_$$name.txt" || why="did not run"; \
	  if grep -qx "$$name" dv/known_failures.txt; then echo "known failure: $$name ($$why)"; \
	  else echo "unexpected failure: $$name ($$why)"; unexpected=$$((unexpected + 1)); fi; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	[ $$unexpected -eq 0 ]
