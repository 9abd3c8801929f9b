# Test list for make test
#
# A test named in dv/known_failures.txt still runs and is reported, but does not fail the target.

UNIT_TESTS := cells regs tdr seq clkctl prpg compactor mask model demo formal

# Top-level tests as name.seed
TOP_TESTS := loc_smoke.1 loc_random.1 loc_random.2 loc_random.3 mode_random.1 mode_random.2 \
  mode_random.3 rand_init.1 rand_init.2 \
  errors.1 busy_requests.1 reset_traffic.1 abort.1 r1_interval.1 r1_apply_x.1 \
  r9_loc.1 r9_los.1 r9_es.1 x_unmasked.1 checker_selftest.1 \
  chan_topup.1 chan_topup.2 chan_topup_cube.1 chan_masks.1 chan_masks.2 chan_scanout.1 \
  chan_refused.1 \
  corner_abort_window.1 corner_abort_sweep.1 corner_los_d1.1 corner_stagger_disabled.1 \
  corner_settle_bounds.1 corner_overhead.1 corner_short_interval.1 corner_reset_capture.1 \
  corner_tm_exit.1 corner_abort_sweep.2 corner_overhead.2

# Features the testbench is told the block refuses with NOT_BUILT (none: every feature is built)
TOP_ARGS ?= +NOT_BUILT=

TB_BUILD := $(BUILD)/tb
DEMO_NETLIST := $(BUILD)/demo/pl_demo_logic_netlist.v

demo-netlist: $(DEMO_NETLIST)

$(DEMO_NETLIST): $(wildcard dv/demo/*.sv) dv/demo/demo_netlist.tcl dv/demo/demo_kyupy_cells.v \
  dv/demo/demo_oracle.py $(VENV)/.stamp
	@mkdir -p $(dir $@)
	$(YOSYS) -q -l $(BUILD)/demo/netlist.log -c dv/demo/demo_netlist.tcl -- $(dir $@)
	$(PYTHON) dv/demo/demo_oracle.py --netlist $@ --prepare

unit-demo: $(DEMO_NETLIST)
unit-demo: UNIT_ARGS = +ROOT=$(CURDIR) +PYTHON=$(CURDIR)/$(PYTHON) +NETLIST=$(CURDIR)/$(DEMO_NETLIST)

$(TB_BUILD)/Vtb_top: $(RTL_SV) $(wildcard dv/tb/*.sv dv/tb/*.svh dv/tb/files.f dv/model/*.sv dv/model/*.svh dv/demo/*.sv dv/demo/files.f)
	@mkdir -p $(TB_BUILD)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) --top-module tb_top -f dv/tb/files.f \
	  -Mdir $(TB_BUILD) -o Vtb_top > $(TB_BUILD)/build.log 2>&1 \
	  || { tail -40 $(TB_BUILD)/build.log; echo "tb_top FAILED (build)"; exit 1; }

top-%: $(TB_BUILD)/Vtb_top $(DEMO_NETLIST) $(VENV)/.stamp
	@name=$(word 1,$(subst ., ,$*)); seed=$(word 2,$(subst ., ,$*)); seed=$${seed:-1}; \
	  mkdir -p $(TB_BUILD)/run/$$name.$$seed; \
	  cd $(TB_BUILD)/run/$$name.$$seed && $(CURDIR)/$(TB_BUILD)/Vtb_top +verilator+rand+reset+2 \
	  +verilator+seed+$$seed +TEST=$$name +SEED=$$seed +ROOT=$(CURDIR) \
	  +PYTHON=$(CURDIR)/$(PYTHON) +NETLIST=$(CURDIR)/$(DEMO_NETLIST) $(TOP_ARGS) > run.log 2>&1; rc=$$?; \
	  tail -3 run.log; \
	  if [ $$rc -eq 0 ] && grep -q '^TEST PASSED' run.log; then echo "top $$name seed $$seed passed"; \
	  else echo "top $$name seed $$seed FAILED (exit $$rc)"; exit 1; fi

# Top-up encoding target of the requirements
ENCODE_ARGS ?=
encode: $(VENV)/.stamp
	$(PYTHON) scripts/encode_cubes.py --self-test
	$(PYTHON) scripts/encode_cubes.py $(ENCODE_ARGS)

# Every test runs, TEST_JOBS at a time; the closing line counts them
TEST_JOBS ?= 4
RESULTS := $(BUILD)/test_results.txt

test:
	@mkdir -p $(BUILD); rm -f $(RESULTS)
	@$(MAKE) --no-print-directory $(VENV)/.stamp $(DEMO_NETLIST) $(TB_BUILD)/Vtb_top \
	  || echo "fail build" >> $(RESULTS)
	@{ for unit in $(UNIT_TESTS); do echo unit-$$unit; done; echo encode; \
	  for case in $(TOP_TESTS); do echo top-$$case; done; } \
	  | xargs -P $(TEST_JOBS) -I{} sh -c '$(MAKE) --no-print-directory {} > $(BUILD)/log_{}.txt 2>&1 \
	    && echo "pass {}" >> $(RESULTS) || echo "fail {}" >> $(RESULTS); tail -1 $(BUILD)/log_{}.txt'
	@passed=$$(grep -c '^pass' $(RESULTS) || true); \
	failed=$$(grep -c '^fail' $(RESULTS) || true); \
	unexpected=0; \
	while read -r result name; do \
	  [ "$$result" = fail ] || continue; \
	  if grep -qx "$$name" dv/known_failures.txt; then echo "known failure: $$name"; \
	  else echo "unexpected failure: $$name (log $(BUILD)/log_$$name.txt)"; unexpected=$$((unexpected + 1)); fi; \
	done < $(RESULTS); \
	echo "$$passed passed, $$failed failed"; \
	[ $$unexpected -eq 0 ]
