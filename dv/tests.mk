# Test list for make test
#
# A test named in dv/known_failures.txt still runs and is reported, but does not fail the target.

UNIT_TESTS := cells regs seq clkctl prpg compactor mask model demo

# Top-level tests as name.seed
TOP_TESTS :=

TB_BUILD := $(BUILD)/tb
DEMO_NETLIST := $(BUILD)/demo/pl_demo_logic_netlist.v

demo-netlist: $(DEMO_NETLIST)

$(DEMO_NETLIST): $(wildcard dv/demo/*.sv) dv/demo/demo_netlist.ys
	@mkdir -p $(dir $@)
	DEMO_OUT=$@ $(YOSYS) -q -l $(BUILD)/demo/netlist.log -s dv/demo/demo_netlist.ys

$(TB_BUILD)/Vtb_top: $(RTL_SV) $(wildcard dv/tb/*.sv dv/tb/*.svh dv/tb/files.f dv/model/*.sv dv/model/*.svh dv/demo/*.sv)
	@mkdir -p $(TB_BUILD)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) --top-module tb_top -f dv/tb/files.f \
	  -Mdir $(TB_BUILD) -o Vtb_top > $(TB_BUILD)/build.log 2>&1 \
	  || { tail -40 $(TB_BUILD)/build.log; echo "tb_top FAILED (build)"; exit 1; }

top-%: $(TB_BUILD)/Vtb_top $(DEMO_NETLIST) venv
	@name=$(word 1,$(subst ., ,$*)); seed=$(word 2,$(subst ., ,$*)); seed=$${seed:-1}; \
	  mkdir -p $(TB_BUILD)/run/$$name.$$seed; \
	  cd $(TB_BUILD)/run/$$name.$$seed && $(CURDIR)/$(TB_BUILD)/Vtb_top +verilator+rand+reset+2 \
	  +verilator+seed+$$seed +TEST=$$name +SEED=$$seed +ROOT=$(CURDIR) \
	  +PYTHON=$(CURDIR)/$(PYTHON) +NETLIST=$(CURDIR)/$(DEMO_NETLIST) > run.log 2>&1; rc=$$?; \
	  tail -3 run.log; \
	  if [ $$rc -eq 0 ] && grep -q '^TEST PASSED' run.log; then echo "top $$name seed $$seed passed"; \
	  else echo "top $$name seed $$seed FAILED (exit $$rc)"; exit 1; fi

# Top-up encoding target of the requirements
encode: venv
	$(PYTHON) scripts/encode_cubes.py --self-test
	$(PYTHON) scripts/encode_cubes.py

# Every test runs; the closing line counts them
test:
	@mkdir -p $(BUILD); rm -f $(BUILD)/test_results.txt; \
	for unit in $(UNIT_TESTS); do \
	  if $(MAKE) --no-print-directory unit-$$unit; then echo "pass unit-$$unit" >> $(BUILD)/test_results.txt; \
	  else echo "fail unit-$$unit" >> $(BUILD)/test_results.txt; fi; \
	done; \
	if $(MAKE) --no-print-directory encode; then echo "pass encode" >> $(BUILD)/test_results.txt; \
	else echo "fail encode" >> $(BUILD)/test_results.txt; fi; \
	for case in $(TOP_TESTS); do \
	  if $(MAKE) --no-print-directory top-$$case; then echo "pass top-$$case" >> $(BUILD)/test_results.txt; \
	  else echo "fail top-$$case" >> $(BUILD)/test_results.txt; fi; \
	done; \
	passed=$$(grep -c '^pass' $(BUILD)/test_results.txt || true); \
	failed=$$(grep -c '^fail' $(BUILD)/test_results.txt || true); \
	unexpected=0; \
	while read -r result name; do \
	  [ "$$result" = fail ] || continue; \
	  if grep -qx "$$name" dv/known_failures.txt; then echo "known failure: $$name"; \
	  else echo "unexpected failure: $$name"; unexpected=$$((unexpected + 1)); fi; \
	done < $(BUILD)/test_results.txt; \
	echo "$$passed passed, $$failed failed"; \
	[ $$unexpected -eq 0 ]
