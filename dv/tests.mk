# Test lists for make test
#
# A test named in dv/known_failures.txt as make test names it (top-010-chan_refused.1, unit-seq)
# still runs and is reported, but does not fail the target.

UNIT_TESTS := cells regs tdr seq clkctl prpg compactor mask model demo formal

# Top-level tests as name.seed, all of them run on the default build 111
TOP_TESTS := loc_smoke.1 loc_random.1 loc_random.2 loc_random.3 mode_random.1 mode_random.2 \
  mode_random.3 rand_init.1 rand_init.2 \
  errors.1 errors_meet.1 errors_meet.2 busy_requests.1 reset_traffic.1 abort.1 r1_interval.1 r1_apply_x.1 \
  irq_interval_clear.1 irq_clear_meet.1 irq_clear_meet.2 ctrl_two_ports.1 ctrl_two_ports.2 \
  mask_none.1 \
  r9_loc.1 r9_los.1 r9_es.1 x_unmasked.1 checker_selftest.1 \
  chan_topup.1 chan_topup.2 chan_topup_cube.1 chan_masks.1 chan_masks.2 chan_scanout.1 \
  chan_refused.1 chan_abort.1 chan_prologue_abort.1 accept_all.1 \
  corner_abort_window.1 corner_abort_sweep.1 corner_los_d1.1 corner_stagger_disabled.1 \
  corner_settle_bounds.1 corner_overhead.1 corner_short_interval.1 corner_reset_capture.1 \
  corner_tm_exit.1 corner_abort_sweep.2 corner_overhead.2 \
  tdr_regs.1 tdr_apply_abort.1 tdr_coherent.1 tdr_resets.1 tdr_resets.2 tdr_overrun.1 \
  tdr_meet.1 tdr_meet.2 tdr_r7.1 tdr_r7.2 tdr_short_scans.1 tdr_hold_reset.1 \
  tm_start_clear.1 tm_clear_sweep.1 tm_clear_meet.1 tm_clear_set.1 tm_run_end.1

# The testbench of the default build is also the coverage build, so every run of it leaves a
# coverage data file. make coverage takes its 21 top-level runs from here and repeats one only when
# its data file is missing, did not pass or is older than the testbench. This moved the coverage
# runs out of make coverage, which used to compile the same build options a second time and run
# those tests again. The unit tests count line coverage for the same reason, and make coverage
# takes their runs when they are newer than every source.

# Every other build runs the tests that show what differs in it. The tests that no build option
# touches (TDR, resets under traffic, busy requests, overhead and the like) run on the default
# build only. FULL=1 brings back the first seed of every test on every build.

# Any build without all three options
OPTION_TESTS := errors.1             # every refusal, with the option's code for ES and channels
OPTION_TESTS += chan_refused.1       # CAPABILITY, each channel feature alone, idle outputs
OPTION_TESTS += accept_all.1         # each launch mode and channel feature, accepted or refused
OPTION_TESTS += mode_random.1        # random configurations over the modes the build has

# With hold latches
HOLD_LATCH_TESTS := r9_es.1          # ten ES patterns against the model
HOLD_LATCH_TESTS += corner_tm_exit.1 # test-mode exit in the V1 update and the ES window
HOLD_LATCH_TESTS += corner_settle_bounds.1 # HU_SETTLE one below the spacing, and refused at it
HOLD_LATCH_TESTS += corner_abort_window.1  # ABORT between a hold-update launch and its capture

# Without hold latches, where hold update must stay high through exits and aborts
PLAIN_TESTS := corner_tm_exit.1      # test-mode exit in a LOC shift and capture window
PLAIN_TESTS += corner_abort_window.1 # ABORT between launch and capture in LOC and LOS
PLAIN_TESTS += tm_clear_sweep.1      # test mode cleared around the START check

# With channels
DECOMP_TESTS := chan_topup.1         # top-up in each launch mode
DECOMP_TESTS += chan_topup_cube.1    # encoder streams, every care bit at the chain scan-ins
DECOMP_TESTS += chan_scanout.1       # compactor outputs on the channels beat by beat

# With channels and the mask unit
DECOMP_MASK_TESTS := chan_masks.1    # per-pattern masks over the X chains, opened and by APPLY

# With the mask unit
MASK_TESTS := r1_apply_x.1           # APPLY that unmasks the X chains with the X sources live
MASK_TESTS += corner_stagger_disabled.1 # slots with a disabled domain, domain 3 masked
MASK_TESTS += corner_abort_sweep.1   # ABORT in every cycle of a pattern, demonstrator masked

# Without the mask unit
NO_MASK_TESTS := x_unmasked.1        # the X chains reach the MISR and fail their intervals
NO_MASK_TESTS += corner_stagger_disabled.1 # slots over domains 0 to 2
NO_MASK_TESTS += corner_abort_sweep.1 # ABORT in every cycle of a pattern, responses unknown

# Default build with the pipelines at their limits
PIPE_TESTS := loc_smoke.1            # LOC end to end
PIPE_TESTS += r9_los.1               # LOS, scan enable falling right after the launch
PIPE_TESTS += r9_es.1                # ES, the first hold-update rise through either depth
PIPE_TESTS += corner_tm_exit.1       # test-mode entry and exit with Q = 4
PIPE_TESTS += tm_clear_sweep.1       # test mode cleared in every cycle around the START check
PIPE_TESTS += tm_run_end.1           # exit decided at the end of BUSY, and an entry right after it
PIPE_TESTS += abort.1                # ABORT just before, at and after the commit point
PIPE_TESTS += corner_abort_window.1  # ABORT between launch and capture in every mode
PIPE_TESTS += mode_random.1          # random configurations

# Under FULL=1 a build leaves out only the tests of units it does not have
NEEDS_HOLD_LATCH := r9_es.1
NEEDS_DECOMP := chan_topup.1 chan_topup_cube.1 chan_scanout.1 chan_abort.1 chan_prologue_abort.1
NEEDS_DECOMP_MASK := chan_masks.1
NEEDS_MASK := corner_abort_sweep.1

option = $(word $(2),$(call build_options,$(1)))
full_tests_of = $(filter-out \
  $(if $(filter 0,$(call option,$(1),1)),$(NEEDS_HOLD_LATCH)) \
  $(if $(filter 0,$(call option,$(1),2)),$(NEEDS_DECOMP) $(NEEDS_DECOMP_MASK)) \
  $(if $(filter 0,$(call option,$(1),3)),$(NEEDS_DECOMP_MASK) $(NEEDS_MASK)), \
  $(filter %.1,$(TOP_TESTS)))
selected_tests_of = $(OPTION_TESTS) \
  $(if $(filter 1,$(call option,$(1),1)),$(HOLD_LATCH_TESTS),$(PLAIN_TESTS)) \
  $(if $(filter 1,$(call option,$(1),2)),$(DECOMP_TESTS)) \
  $(if $(filter 11,$(call option,$(1),2)$(call option,$(1),3)),$(DECOMP_MASK_TESTS)) \
  $(if $(filter 1,$(call option,$(1),3)),$(MASK_TESTS),$(NO_MASK_TESTS))
top_tests_of = $(strip $(if $(filter 111,$(1)),$(TOP_TESTS), \
  $(if $(filter $(PIPE_BUILDS),$(1)),$(PIPE_TESTS), \
  $(if $(FULL),$(full_tests_of),$(selected_tests_of)))))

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

# Top-level testbench of one build, in $(BUILD)/tb_<build>. The binaries are named targets, so
# that make top-BUILD-NAME.SEED takes the rule of its own build even when only the default
# build's testbench is there.
TB_BUILDS := $(BUILDS) $(PIPE_BUILDS)
TB_BINARIES := $(foreach build,$(TB_BUILDS),$(BUILD)/tb_$(build)/Vtb_top)

# The default build carries the coverage instrumentation and the test plan's cover points, so
# that make coverage can take its runs from make test instead of building and running them again.
$(TB_BINARIES): $(BUILD)/tb_%/Vtb_top: $(TB_SOURCES)
	@mkdir -p $(@D)
	+@$(VERILATOR) $(VERILATOR_SIM_FLAGS) $(TB_FLAGS) -MAKEFLAGS OPT_FAST=$(TB_OPT) \
	  --top-module tb_top -f dv/tb/files.f $(if $(filter 111,$*),$(COV_TB_FLAGS)) \
	  $(call build_params,$*) -Mdir $(@D) -o Vtb_top \
	  > $(@D)/build.log 2>&1 \
	  || { tail -40 $(@D)/build.log; echo "tb_top build $* FAILED (build)"; exit 1; }

# One top-level test: $(1) is the build, $(2) the name.seed. The model calls the demonstrator
# oracle once per run, up to 16 times in a test, and each call used to load Python, numpy and
# kyupy and the simulator again, which took more CPU time than the simulation. So an oracle
# server runs beside the test and keeps them loaded, and each call hands it the request. The
# server is waited for, so its CPU time counts with the test's.
define run_top
@build=$(1); name=$(word 1,$(subst ., ,$(2))); seed=$(word 2,$(subst ., ,$(2))); \
  seed=$${seed:-1}; run=$(BUILD)/tb_$$build/run/$$name.$$seed; \
  mkdir -p $$run; rm -f $$run/coverage.dat; \
  cd $$run || exit 1; \
  $(CURDIR)/$(PYTHON) $(CURDIR)/dv/demo/demo_oracle.py --serve $$PWD/oracle.sock > oracle.log 2>&1 & \
  server=$$!; \
  PL_DEMO_ORACLE_SERVER=$$PWD/oracle.sock $(CURDIR)/$(BUILD)/tb_$$build/Vtb_top \
  +verilator+rand+reset+2 +verilator+seed+$$seed +TEST=$$name +SEED=$$seed +ROOT=$(CURDIR) \
  +PYTHON=$(CURDIR)/$(PYTHON) +NETLIST=$(CURDIR)/$(DEMO_NETLIST) > run.log 2>&1; rc=$$?; \
  kill $$server 2>/dev/null; wait $$server; \
  tail -3 run.log; \
  if [ $$rc -eq 0 ] && grep -q '^TEST PASSED' run.log; then \
    echo "top $$name seed $$seed build $$build passed"; \
  else echo "top $$name seed $$seed build $$build FAILED (exit $$rc)"; exit 1; fi
endef

# make top-NAME.SEED runs the default build, make top-BUILD-NAME.SEED any other. A name that
# starts with a build is refused here rather than run on the default build.
top-%: $(BUILD)/tb_111/Vtb_top $(DEMO_NETLIST) $(VENV)/.stamp
	$(if $(filter $(addsuffix -%,$(TB_BUILDS)),$*),$(error top-$* matched the default build's rule))
	$(call run_top,111,$*)

define top_rules
top-$(1)-%: $(BUILD)/tb_$(1)/Vtb_top $(DEMO_NETLIST) $(VENV)/.stamp
	$$(call run_top,$(1),$$*)

check-top-$(1)-%: $(BUILD)/tb_$(1)/Vtb_top $(DEMO_NETLIST) $(VENV)/.stamp
	$$(call record,top-$(1)-$$*)
endef
$(foreach build,$(TB_BUILDS),$(eval $(call top_rules,$(build))))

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
RESULTS := $(BUILD)/test_results.txt
record = $(call record_in,$(1),$(RESULTS))

check-unit-demo: $(DEMO_NETLIST)

check-%: $(VENV)/.stamp
	$(call record,$*)

# The selected tests of every build run TEST_JOBS jobs at a time. The testbench builds and the
# sequencer's unit test take longest, so they start first. A test that never ran counts as failed.
TEST_NAMES := $(addprefix unit-,$(UNIT_TESTS)) encode tfcov-sample \
  $(foreach build,$(BUILDS) $(PIPE_BUILDS),$(addprefix top-$(build)-,$(call top_tests_of,$(build))))

test: $(VENV)/.stamp
	@mkdir -p $(BUILD); rm -f $(RESULTS); touch $(RESULTS)
	@$(MAKE) $(PARALLEL) -k $(foreach build,$(BUILDS) $(PIPE_BUILDS),$(BUILD)/tb_$(build)/Vtb_top) \
	  $(addprefix check-,$(filter unit-seq,$(TEST_NAMES)) $(filter-out unit-seq,$(TEST_NAMES))) \
	  || true
	$(call summarize,$(RESULTS),$(TEST_NAMES),test)
