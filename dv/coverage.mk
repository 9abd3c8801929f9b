# Line and branch coverage of rtl/ over the unit and top-level test lists

VERILATOR_COVERAGE ?= verilator_coverage
COV_MIN ?= 90
COV_JOBS ?= 3

# The default build runs the full lists
COV_UNIT_TESTS ?= $(UNIT_TESTS)
COV_TOP_TESTS ?= $(TOP_TESTS)

COV_DIR := $(BUILD)/coverage
COV_DATA := $(COV_DIR)/data
COV_RESULTS := $(COV_DIR)/test_results.txt
COV_FLAGS := --coverage-line
COV_TB := $(COV_DIR)/tb/Vtb_top
COV_UNIT_BINS := $(foreach unit,$(COV_UNIT_TESTS),$(COV_DIR)/unit/$(unit)/Vtb_$(unit))
COV_UNIT_SOURCES := $(wildcard dv/unit/*/* dv/model/* dv/demo/*.sv dv/demo/files.f dv/formal/*.sv)
COV_TB_SOURCES := $(wildcard dv/tb/*.sv dv/tb/*.svh dv/tb/files.f dv/model/*.sv dv/model/*.svh \
  dv/demo/*.sv dv/demo/files.f)
COV_PLUSARGS = +ROOT=$(CURDIR) +PYTHON=$(CURDIR)/$(PYTHON) +NETLIST=$(CURDIR)/$(DEMO_NETLIST)

.PHONY: coverage coverage-build coverage-report

# The cover points of the test plan are bound into tb_top in this build only
$(COV_TB): $(RTL_SV) $(COV_TB_SOURCES)
	@mkdir -p $(dir $@)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) $(COV_FLAGS) --coverage-user --top-module tb_top \
	  -f dv/tb/files.f dv/tb/pl_tb_coverage.sv -Mdir $(dir $@) -o Vtb_top > $(dir $@)build.log 2>&1 \
	  || { tail -40 $(dir $@)build.log; echo "coverage tb_top FAILED (build)"; exit 1; }

$(COV_UNIT_BINS): $(COV_DIR)/unit/%: $(RTL_SV) $(COV_UNIT_SOURCES)
	@mkdir -p $(dir $@)
	@unit=$(notdir $(patsubst %/,%,$(dir $@))); \
	  $(VERILATOR) $(VERILATOR_SIM_FLAGS) $(COV_FLAGS) --top-module tb_$$unit -f dv/unit/$$unit/files.f \
	  -Mdir $(dir $@) -o Vtb_$$unit > $(dir $@)build.log 2>&1 \
	  || { tail -40 $(dir $@)build.log; echo "coverage unit $$unit FAILED (build)"; exit 1; }

coverage-build: $(VENV)/.stamp $(DEMO_NETLIST) $(COV_UNIT_BINS) $(COV_TB)

# One run of a unit or top-level test; its data file is written only when the simulation ends
cov-unit-%:
	@cd $(COV_DIR)/unit/$* && ./Vtb_$* +verilator+rand+reset+2 +verilator+seed+1 $(COV_PLUSARGS) \
	  +verilator+coverage+file+$(CURDIR)/$(COV_DATA)/unit-$*.dat > run.log 2>&1; rc=$$?; \
	  if [ $$rc -eq 0 ] && grep -q '^TEST PASSED' run.log; then echo "pass unit-$*"; \
	  else echo "fail unit-$*"; fi >> $(CURDIR)/$(COV_RESULTS)

cov-top-%:
	@name=$(word 1,$(subst ., ,$*)); seed=$(word 2,$(subst ., ,$*)); seed=$${seed:-1}; \
	  mkdir -p $(COV_DIR)/tb/run/$$name.$$seed; \
	  cd $(COV_DIR)/tb/run/$$name.$$seed && $(CURDIR)/$(COV_TB) +verilator+rand+reset+2 \
	  +verilator+seed+$$seed +TEST=$$name +SEED=$$seed $(COV_PLUSARGS) \
	  +verilator+coverage+file+$(CURDIR)/$(COV_DATA)/top-$*.dat > run.log 2>&1; rc=$$?; \
	  if [ $$rc -eq 0 ] && grep -q '^TEST PASSED' run.log; then echo "pass top-$*"; \
	  else echo "fail top-$*"; fi >> $(CURDIR)/$(COV_RESULTS)

# A failing test that is not a known failure, or a passing test without its data file, fails the
# target, after the report so the figures can still be read
coverage: coverage-build
	@rm -rf $(COV_DATA) $(COV_RESULTS); mkdir -p $(COV_DATA)
	@start=$$(date +%s); \
	  { for unit in $(COV_UNIT_TESTS); do echo cov-unit-$$unit; done; \
	    for case in $(COV_TOP_TESTS); do echo cov-top-$$case; done; } \
	  | xargs -P $(COV_JOBS) -I{} $(MAKE) --no-print-directory {}; \
	  echo "tests ran in $$(( $$(date +%s) - start )) s"
	@$(MAKE) --no-print-directory coverage-report

coverage-report:
	@rm -rf $(COV_DIR)/annotate
	@bad=0; expected=0; \
	  for name in $(addprefix unit-,$(COV_UNIT_TESTS)) $(addprefix top-,$(COV_TOP_TESTS)); do \
	    expected=$$((expected + 1)); \
	    if grep -qx "pass $$name" $(COV_RESULTS); then \
	      [ -s $(COV_DATA)/$$name.dat ] || { echo "missing data file of $$name"; bad=1; }; \
	    elif grep -qx "$$name" dv/known_failures.txt; then echo "known failure, no data: $$name"; \
	    else echo "failed test: $$name (log under $(COV_DIR))"; bad=1; fi; \
	  done; \
	  [ $$(wc -l < $(COV_RESULTS)) -eq $$expected ] || { echo "test results incomplete"; bad=1; }; \
	  echo $$bad > $(COV_DIR)/tests_bad.txt
	$(VERILATOR_COVERAGE) --write $(COV_DIR)/merged.dat $(COV_DATA)/*.dat
	$(VERILATOR_COVERAGE) --annotate $(COV_DIR)/annotate --annotate-all --annotate-min 1 \
	  --annotate-points $(COV_DIR)/merged.dat > $(COV_DIR)/summary.txt
	$(PYTHON) scripts/coverage_report.py --data $(COV_DIR)/merged.dat --summary $(COV_DIR)/summary.txt \
	  --exclusions dv/coverage_exclusions.txt --tests $(COV_DATA)/top-*.dat --min $(COV_MIN) \
	  --rtl $(RTL_SV) | tee $(COV_DIR)/report.txt
	@[ $$(cat $(COV_DIR)/tests_bad.txt) -eq 0 ]
