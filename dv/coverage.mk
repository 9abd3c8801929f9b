# Line and branch coverage of rtl/ and the test plan's cover points

VERILATOR_COVERAGE ?= verilator_coverage
COV_MIN ?= 90
COV_JOBS ?= 3

# Every unit test, and those top-level tests of the default build that together with the unit
# tests reach every point the whole top-level list reaches, with each cover point hit by two runs
# where the whole list has two. The longest go first. The README names these runs.
COV_UNIT_TESTS ?= $(UNIT_TESTS)
COV_TOP_TESTS ?= tdr_resets.2 chan_masks.2 chan_masks.1 tdr_resets.1 tdr_coherent.1 \
  corner_reset_capture.1 corner_tm_exit.1 loc_random.3 busy_requests.1 chan_topup.2 mask_none.1 \
  r1_apply_x.1 reset_traffic.1 corner_overhead.1 corner_overhead.2 errors.1 \
  corner_abort_sweep.1 corner_abort_sweep.2 tdr_overrun.1 chan_topup_cube.1 mode_random.1

COV_DIR := $(BUILD)/coverage
COV_DATA := $(COV_DIR)/data
COV_RUNS := $(COV_DIR)/runs.txt
COV_RESULTS := $(BUILD)/results/coverage.txt
COV_FLAGS := --coverage-line
COV_TB := $(BUILD)/tb_111/Vtb_top
COV_TB_FLAGS := $(COV_FLAGS) --coverage-user dv/tb/pl_tb_coverage.sv
COV_UNIT_SOURCES := $(wildcard dv/unit/*/* dv/model/* dv/demo/*.sv dv/demo/files.f dv/formal/*.sv)
COV_PLUSARGS = +ROOT=$(CURDIR) +PYTHON=$(CURDIR)/$(PYTHON) +NETLIST=$(CURDIR)/$(DEMO_NETLIST)
COV_CHECKS := coverage_lines coverage_branches coverage_points

.PHONY: coverage coverage-runs coverage-report

# A unit run is taken from make test when its data file is newer than every source and its log
# says it passed. Any other run is made again here, with its build.
cov-unit-%: $(DEMO_NETLIST) $(VENV)/.stamp
	@run=$(BUILD)/unit/$*; stale=; \
	  for source in $(RTL_SV) $(COV_UNIT_SOURCES); do \
	    [ $$source -nt $$run/coverage.dat ] && { stale=1; break; }; \
	  done; \
	  if [ -n "$$stale" ] || ! grep -qs '^TEST PASSED' $$run/run.log; then \
	    $(MAKE) --no-print-directory unit-$* UNIT_COVERAGE=1 > /dev/null 2>&1; fi; \
	  if [ -s $$run/coverage.dat ] && grep -qs '^TEST PASSED' $$run/run.log; then \
	    cp $$run/coverage.dat $(COV_DATA)/unit-$*.dat && echo "pass coverage-unit-$*"; \
	  else echo "fail coverage-unit-$*"; fi | tee -a $(CURDIR)/$(COV_RUNS)

# A top-level run is taken from make test when its data file is newer than the testbench and its
# log says it passed. Any other run is made again here.
cov-top-%: $(COV_TB) $(DEMO_NETLIST) $(VENV)/.stamp
	@run=$(BUILD)/tb_111/run/$*; \
	  if [ ! $$run/coverage.dat -nt $(COV_TB) ] || ! grep -qs '^TEST PASSED' $$run/run.log; then \
	    $(MAKE) --no-print-directory top-$* > /dev/null 2>&1; fi; \
	  if [ -s $$run/coverage.dat ] && grep -qs '^TEST PASSED' $$run/run.log; then \
	    cp $$run/coverage.dat $(COV_DATA)/top-$*.dat && echo "pass coverage-top-$*"; \
	  else echo "fail coverage-top-$*"; fi | tee -a $(CURDIR)/$(COV_RUNS)

# The testbench build goes first, and the unit tests run beside it
coverage-runs:
	@rm -rf $(COV_DATA) $(COV_RUNS); mkdir -p $(COV_DATA); touch $(COV_RUNS)
	@start=$$(date +%s); \
	  $(MAKE) --no-print-directory -k -j $(COV_JOBS) $(COV_TB) \
	    $(addprefix cov-unit-,$(COV_UNIT_TESTS)) $(addprefix cov-top-,$(COV_TOP_TESTS)) || true; \
	  echo "coverage builds and runs took $$(( $$(date +%s) - start )) s"

# A test that failed or left no data file fails the target, after the report so that the
# figures can still be read. A report that did not finish fails every check.
coverage: $(VENV)/.stamp
	@$(MAKE) --no-print-directory coverage-runs
	@$(MAKE) --no-print-directory coverage-report

coverage-report:
	@mkdir -p $(dir $(COV_RESULTS)); rm -rf $(COV_RESULTS) $(COV_DIR)/annotate $(COV_DIR)/merged.dat
	@bad=0; \
	  for name in $(addprefix unit-,$(COV_UNIT_TESTS)) $(addprefix top-,$(COV_TOP_TESTS)); do \
	    if grep -qx "pass coverage-$$name" $(COV_RUNS) 2>/dev/null; then \
	      if [ -s $(COV_DATA)/$$name.dat ]; then echo "pass coverage-$$name" >> $(COV_RESULTS); \
	      else echo "missing data file of $$name"; echo "fail coverage-$$name" >> $(COV_RESULTS); bad=1; fi; \
	    else \
	      echo "fail coverage-$$name" >> $(COV_RESULTS); \
	      if grep -qx "$${name/#top-/top-111-}" dv/known_failures.txt; then echo "known failure, no data: $$name"; \
	      else echo "failed or did not run: $$name (log under $(COV_DIR))"; bad=1; fi; \
	    fi; \
	  done; \
	  echo $$bad > $(COV_DIR)/tests_bad.txt
	@$(VERILATOR_COVERAGE) --write $(COV_DIR)/merged.dat $(COV_DATA)/*.dat \
	  && $(VERILATOR_COVERAGE) --annotate $(COV_DIR)/annotate --annotate-all --annotate-min 1 \
	    --annotate-points $(COV_DIR)/merged.dat > $(COV_DIR)/summary.txt \
	  && $(PYTHON) scripts/coverage_report.py --data $(COV_DIR)/merged.dat \
	    --summary $(COV_DIR)/summary.txt --exclusions dv/coverage_exclusions.txt \
	    --tests $(COV_DATA)/top-*.dat --min $(COV_MIN) --rtl $(RTL_SV) \
	    --results $(COV_RESULTS) | tee $(COV_DIR)/report.txt; \
	  for check in $(COV_CHECKS); do \
	    grep -qE "^(pass|fail) $$check$$" $(COV_RESULTS) || echo "fail $$check" >> $(COV_RESULTS); \
	  done
	@passed=$$(grep -c '^pass ' $(COV_RESULTS)); failed=$$(grep -c '^fail ' $(COV_RESULTS)); \
	  echo "coverage: $$passed passed, $$failed failed (results in $(COV_RESULTS))"; \
	  ! grep -qE '^fail coverage_' $(COV_RESULTS) && [ $$(cat $(COV_DIR)/tests_bad.txt) -eq 0 ]
