# Passau scan network: lint, elaboration, tests and formal, included by the top Makefile
#
# make psn-lint       Verilator -Wall and slang on every build and top, and the format check
# make psn-elab       Yosys reads every build of the reference ring and checks latches, loops, drivers
# make psn-test       unit tests and the ring tests of every build, with a closing pass/fail count
# make psn-formal     SymbiYosys tasks of psn/dv/formal/tasks.list
# make psn-unit-NAME  one unit test (psn/dv/unit/NAME)
# make psn-top-BUILD-NAME.SEED   one ring test on build BUILD (for example w16r1)

# CPU time (user and system) of each target, measured one after the other on a clean build folder
# with an empty compiler cache and two jobs (TEST_JOBS, MUTANT_JOBS, FORMAL_JOBS), on an 8-core
# machine that other jobs shared.
#   target       core-minutes
#   psn-lint      0.2
#   psn-elab      3.9
#   psn-test     27.7 (33.4 with the testbenches at -Og)
#   psn-mutants  27.5
#   psn-formal    4.3
# That is 63.6 core-minutes against the 30 planned for the scan network. Nearly all of psn-test
# and psn-mutants is C++ compilation. The repair controller's unit test takes 7.3 of them per
# build, and half of that is one source file, because Verilator inlines every call of the test's
# functions with their 4096-bit arguments into one initial block of about 59,000 lines. A mutant
# recompiles most of its unit test even with a warm compiler cache, because every file includes
# the precompiled header and the mutation changes it.

PSN_DIR := psn
PSN_BUILD := $(BUILD)/psn
PSN_F := $(PSN_DIR)/rtl/psn.f
PSN_RTL_SV := $(shell find $(PSN_DIR)/rtl -name '*.sv' 2>/dev/null | sort)

# Builds as w<W>r<REPAIR_EN>
PSN_BUILDS := w16r1 w16r0 w32r1 w32r0
psn_width = $(patsubst w%,%,$(firstword $(subst r, ,$(1))))
psn_repair = $(lastword $(subst r, ,$(1)))
psn_params = -GW=$(call psn_width,$(1)) -GREPAIR_EN=$(call psn_repair,$(1))

# Tops linted alone besides the ring, with their parameters
PSN_LINT_TOPS := psn_scan_node:N_CH=1 psn_scan_node:N_CH=8 psn_scan_node:N_CH=16 \
  psn_repair_node: psn_bus_stage: psn_test_clock_cell: psn_host_top:REPAIR_EN=0
PSN_LINT_CHECKS := $(addprefix psn-lint-ring-,$(PSN_BUILDS)) \
  $(foreach top,$(PSN_LINT_TOPS),psn-lint-top-$(subst :,-,$(subst =,_,$(top)))) psn-lint-format

psn-lint:
	@mkdir -p $(RESULTS_DIR); rm -f $(RESULTS_DIR)/psn-lint.txt; touch $(RESULTS_DIR)/psn-lint.txt
	@$(MAKE) $(PARALLEL) -k $(addprefix record-,$(PSN_LINT_CHECKS)) || true
	$(call summarize,$(RESULTS_DIR)/psn-lint.txt,$(PSN_LINT_CHECKS),psn-lint)

record-psn-lint-%:
	$(call record_in,psn-lint-$*,$(RESULTS_DIR)/psn-lint.txt)

psn-lint-ring-%:
	@params="$(call psn_params,$*)"; echo "lint verilator psn_ring $* $$params" && \
	  $(VERILATOR) --lint-only -Wall -f $(PSN_F) --top-module psn_ring $$params && \
	  echo "lint slang psn_ring $*" && \
	  $(SLANG) -q -f $(PSN_F) --top psn_ring $$(echo $$params | sed 's/-G/-G /g') && \
	  echo "lint psn_ring $* clean"

# psn-lint-top-<module>-<PARAM>_<value>, or psn-lint-top-<module>- without a parameter
psn-lint-top-%:
	@top=$(firstword $(subst -, ,$*)); \
	  param=$$(echo "$(word 2,$(subst -, ,$*))" | sed 's/_\([^_]*\)$$/=\1/'); \
	  params=$${param:+-G$$param}; echo "lint $$top $$params" && \
	  $(VERILATOR) --lint-only -Wall -f $(PSN_F) --top-module $$top $$params && \
	  $(SLANG) -q -f $(PSN_F) --top $$top $$(echo $$params | sed 's/-G/-G /g') && \
	  echo "lint $$top $$params clean"

psn-lint-format:
	@echo "psn format check" && $(VERIBLE_FORMAT) --verify --inplace $(PSN_RTL_SV) && echo "format clean"

# Elaboration, one job per build
PSN_ELAB_CHECKS := $(addprefix psn-elab-,$(PSN_BUILDS))

psn-elab:
	@mkdir -p $(PSN_BUILD)/elab $(RESULTS_DIR)
	@rm -f $(RESULTS_DIR)/psn-elab.txt; touch $(RESULTS_DIR)/psn-elab.txt
	@$(MAKE) $(PARALLEL) -k $(addprefix record-psn-elab-,$(PSN_BUILDS)) || true
	$(call summarize,$(RESULTS_DIR)/psn-elab.txt,$(PSN_ELAB_CHECKS),psn-elab)

record-psn-elab-%:
	$(call record_in,psn-elab-$*,$(RESULTS_DIR)/psn-elab.txt)

psn-elab-%:
	@mkdir -p $(PSN_BUILD)/elab; echo "psn elab build $*"; \
	  PSN_W=$(call psn_width,$*) PSN_REPAIR_EN=$(call psn_repair,$*) \
	    $(YOSYS) -q -l $(PSN_BUILD)/elab/ring_$*.log -c $(PSN_DIR)/scripts/elab.tcl \
	    && echo "psn elab build $* clean"

# Unit tests: psn/dv/unit/<name>/tb_<name>.sv with its file list
PSN_UNIT_TESTS := $(notdir $(wildcard $(PSN_DIR)/dv/unit/*))

# $(call psn_unit_run,name,build folder,parameters)
define psn_unit_run
@mkdir -p $(2)
+@$(VERILATOR) $(UNIT_FLAGS) --top-module tb_$(1) -f $(PSN_DIR)/dv/unit/$(1)/files.f $(3) \
  -Mdir $(2) -o Vtb_$(1) > $(2)/build.log 2>&1 \
  || { tail -40 $(2)/build.log; echo "psn unit $(1) $(3) FAILED (build)"; exit 1; }
@cd $(2) && ./Vtb_$(1) +verilator+rand+reset+2 +verilator+seed+1 $(UNIT_ARGS) \
  > run.log 2>&1; rc=$$?; tail -5 run.log; \
  if [ $$rc -eq 0 ] && grep -q '^TEST PASSED' run.log; then echo "psn unit $(1) $(3) passed"; \
  else echo "psn unit $(1) $(3) FAILED (exit $$rc)"; exit 1; fi
endef

psn-unit-%:
	$(call psn_unit_run,$*,$(PSN_BUILD)/unit/$*)

# The repair controller's test runs at both bus widths, each built in a folder of its own
psn-unit-repair_ctrl: psn-unit-repair_ctrl-w16 psn-unit-repair_ctrl-w32
	@echo "psn unit repair_ctrl passed at W = 16 and W = 32"

psn-unit-repair_ctrl-w%:
	$(call psn_unit_run,repair_ctrl,$(PSN_BUILD)/unit/repair_ctrl_w$*,-GW=$*)

# The clock cell declares no time unit and takes the compile's default, so its test is built
# twice, with the cell at 1 ps and at 1 ns, each in a folder of its own. At 1 ns the cell sees
# times that are not whole numbers of its unit.
psn-unit-clock_cell: psn-unit-clock_cell-1ps psn-unit-clock_cell-1ns
	@echo "psn unit clock_cell passed with the cell at a time unit of 1 ps and of 1 ns"

psn-unit-clock_cell-%:
	$(call psn_unit_run,clock_cell,$(PSN_BUILD)/unit/clock_cell_$*,--timescale $*/1ps)

# Inside psn-test every testbench is built first, and the tests then run with PSN_TB_PREBUILT set
# and never build. A testbench build removes its old binary first, so that a test never runs one
# whose build failed. Each test runs in a make of its own, and tests that rebuilt a shared testbench
# would all compile into its folder at once. Their compilers then overwrite each other's
# precompiled header while the compiler cache stores it, and the cache hands the truncated header
# to every later build of the same sources.
psn_tb_dep = $(if $(PSN_TB_PREBUILT),,$(1))

# C++ optimisation of the fast code of the ring and repair testbenches. All their tests together
# simulate for under a minute, while a ring testbench compiles its fast code in about 40% less CPU
# time at -O0 than at -Og, which makes its tests about three times slower.
PSN_TB_OPT ?= -O0

# Ring testbench of one build, in $(PSN_BUILD)/tb_<build>; the test lists are in
# psn/dv/tb/tests.mk
PSN_TB_SOURCES = $(PSN_RTL_SV) $(wildcard $(PSN_DIR)/dv/tb/*.sv $(PSN_DIR)/dv/tb/*.svh \
  $(PSN_DIR)/dv/tb/files.f $(PSN_DIR)/dv/model/*.sv $(PSN_DIR)/dv/model/*.svh)

$(PSN_BUILD)/tb_%/Vpsn_tb_top: $(PSN_TB_SOURCES)
	@mkdir -p $(@D); rm -f $@
	+@$(VERILATOR) $(VERILATOR_SIM_FLAGS) -MAKEFLAGS OPT_FAST=$(PSN_TB_OPT) \
	  --top-module psn_tb_top -f $(PSN_DIR)/dv/tb/files.f $(call psn_params,$*) -Mdir $(@D) \
	  -o Vpsn_tb_top > $(@D)/build.log 2>&1 \
	  || { tail -40 $(@D)/build.log; echo "psn tb build $* FAILED (build)"; exit 1; }

define psn_run_top
@build=$(1); name=$(word 1,$(subst ., ,$(2))); seed=$(word 2,$(subst ., ,$(2))); \
  seed=$${seed:-1}; run=$(PSN_BUILD)/tb_$$build/run/$$name.$$seed; mkdir -p $$run; \
  [ -x $(PSN_BUILD)/tb_$$build/Vpsn_tb_top ] \
    || { echo "psn top $$name seed $$seed build $$build FAILED (no testbench build)"; exit 1; }; \
  cd $$run && $(CURDIR)/$(PSN_BUILD)/tb_$$build/Vpsn_tb_top +verilator+rand+reset+2 \
  +verilator+seed+$$seed +TEST=$$name +SEED=$$seed +ROOT=$(CURDIR) > run.log 2>&1; rc=$$?; \
  tail -3 run.log; \
  if [ $$rc -eq 0 ] && grep -q '^TEST PASSED' run.log; then \
    echo "psn top $$name seed $$seed build $$build passed"; \
  else echo "psn top $$name seed $$seed build $$build FAILED (exit $$rc)"; exit 1; fi
endef

define psn_top_rules
psn-top-$(1)-%: $(call psn_tb_dep,$(PSN_BUILD)/tb_$(1)/Vpsn_tb_top)
	$$(call psn_run_top,$(1),$$*)
endef
$(foreach build,$(PSN_BUILDS),$(eval $(call psn_top_rules,$(build))))

# Repair testbench of one build, in $(PSN_BUILD)/rtb_<build>
PSN_RTB_SOURCES = $(PSN_RTL_SV) $(wildcard $(PSN_DIR)/dv/rtb/*.sv $(PSN_DIR)/dv/rtb/*.svh \
  $(PSN_DIR)/dv/rtb/files.f)

$(PSN_BUILD)/rtb_%/Vpsn_rtb_top: $(PSN_RTB_SOURCES)
	@mkdir -p $(@D); rm -f $@
	+@$(VERILATOR) $(VERILATOR_SIM_FLAGS) -MAKEFLAGS OPT_FAST=$(PSN_TB_OPT) \
	  --top-module psn_rtb_top -f $(PSN_DIR)/dv/rtb/files.f $(call psn_params,$*) -Mdir $(@D) \
	  -o Vpsn_rtb_top > $(@D)/build.log 2>&1 \
	  || { tail -40 $(@D)/build.log; echo "psn rtb build $* FAILED (build)"; exit 1; }

define psn_run_rtop
@build=$(1); name=$(word 1,$(subst ., ,$(2))); seed=$(word 2,$(subst ., ,$(2))); \
  seed=$${seed:-1}; run=$(PSN_BUILD)/rtb_$$build/run/$$name.$$seed; mkdir -p $$run; \
  [ -x $(PSN_BUILD)/rtb_$$build/Vpsn_rtb_top ] \
    || { echo "psn rtop $$name seed $$seed build $$build FAILED (no testbench build)"; exit 1; }; \
  cd $$run && $(CURDIR)/$(PSN_BUILD)/rtb_$$build/Vpsn_rtb_top +verilator+rand+reset+2 \
  +verilator+seed+$$seed +TEST=$$name +SEED=$$seed +ROOT=$(CURDIR) > run.log 2>&1; rc=$$?; \
  tail -3 run.log; \
  if [ $$rc -eq 0 ] && grep -q '^TEST PASSED' run.log; then \
    echo "psn rtop $$name seed $$seed build $$build passed"; \
  else echo "psn rtop $$name seed $$seed build $$build FAILED (exit $$rc)"; exit 1; fi
endef

define psn_rtop_rules
psn-rtop-$(1)-%: $(call psn_tb_dep,$(PSN_BUILD)/rtb_$(1)/Vpsn_rtb_top)
	$$(call psn_run_rtop,$(1),$$*)
endef
$(foreach build,$(PSN_BUILDS),$(eval $(call psn_rtop_rules,$(build))))

# Test lists: PSN_TOP_TESTS_<build> and PSN_RTOP_TESTS_<build>, as name.seed. A test list file
# that builds a testbench variant of its own adds its binary to PSN_EXTRA_TB_BINARIES, so that
# the variant is built once before its tests run side by side.
-include $(PSN_DIR)/dv/tb/tests.mk
-include $(PSN_DIR)/dv/rtb/tests.mk

PSN_TEST_CHECKS = $(addprefix psn-unit-,$(PSN_UNIT_TESTS)) \
  $(foreach build,$(PSN_BUILDS),$(addprefix psn-top-$(build)-,$(PSN_TOP_TESTS_$(build))) \
  $(addprefix psn-rtop-$(build)-,$(PSN_RTOP_TESTS_$(build))))

# The testbench builds come first, so that the test jobs do not race to build them
psn-test:
	@mkdir -p $(RESULTS_DIR); rm -f $(RESULTS_DIR)/psn-test.txt; touch $(RESULTS_DIR)/psn-test.txt
	@$(MAKE) $(PARALLEL) -k $(foreach build,$(PSN_BUILDS),\
	  $(if $(PSN_TOP_TESTS_$(build)),$(PSN_BUILD)/tb_$(build)/Vpsn_tb_top) \
	  $(if $(PSN_RTOP_TESTS_$(build)),$(PSN_BUILD)/rtb_$(build)/Vpsn_rtb_top)) \
	  $(PSN_EXTRA_TB_BINARIES) || true
	@$(MAKE) $(PARALLEL) -k PSN_TB_PREBUILT=1 $(addprefix record-,$(PSN_TEST_CHECKS)) || true
	$(call summarize,$(RESULTS_DIR)/psn-test.txt,$(PSN_TEST_CHECKS),psn-test)

record-psn-unit-%:
	$(call record_in,psn-unit-$*,$(RESULTS_DIR)/psn-test.txt)

record-psn-top-%:
	$(call record_in,psn-top-$*,$(RESULTS_DIR)/psn-test.txt)

record-psn-rtop-%:
	$(call record_in,psn-rtop-$*,$(RESULTS_DIR)/psn-test.txt)

# Formal tasks as sby-file:task, one per line of psn/dv/formal/tasks.list
PSN_FORMAL_TASKS := $(shell cat $(PSN_DIR)/dv/formal/tasks.list 2>/dev/null)
PSN_FORMAL_CHECKS := $(foreach run,$(PSN_FORMAL_TASKS),psn-formal-$(subst :,-,$(run)))
PSN_FORMAL_BUILD := $(PSN_BUILD)/formal

psn-formal:
	@mkdir -p $(PSN_FORMAL_BUILD) $(RESULTS_DIR); rm -f $(RESULTS_DIR)/psn-formal.txt
	@touch $(RESULTS_DIR)/psn-formal.txt
	@for run in $(PSN_FORMAL_TASKS); do echo $$run; done \
	  | xargs -P $(FORMAL_JOBS) -I{} sh -c 'run={}; file=$${run%%:*}; task=$${run#*:}; \
	    dv/formal/run_formal.sh $(PSN_DIR)/dv/formal/$$file.sby $$task \
	    $(PSN_FORMAL_BUILD)/$$file/$$task > $(PSN_FORMAL_BUILD)/$$file.$$task.result 2>&1; rc=$$?; \
	    cat $(PSN_FORMAL_BUILD)/$$file.$$task.result; \
	    if [ $$rc -eq 0 ]; then echo "pass psn-formal-$$file-$$task" >> $(RESULTS_DIR)/psn-formal.txt; \
	    else echo "fail psn-formal-$$file-$$task" >> $(RESULTS_DIR)/psn-formal.txt; fi' || true
	$(call summarize,$(RESULTS_DIR)/psn-formal.txt,$(or $(PSN_FORMAL_CHECKS),psn-formal-tasks),psn-formal,$(PSN_FORMAL_BUILD))

.PHONY: psn-lint psn-lint-format psn-elab psn-test psn-formal

include $(PSN_DIR)/syn/synth.mk

# One-line RTL faults of the scan network's units, in a table of their own, each applied to a
# copy and run against the test its row names
PSN_MUTANT_TABLE := $(PSN_DIR)/dv/mutants/mutants.tsv
PSN_MUTANT_UNITS ?= scan_node repair_node clock_cell host repair_ctrl
PSN_MUTANT_WORK := $(PSN_BUILD)/mutants
PSN_MUTANT_CHECKS = $(or $(addprefix psn-mutant-,$(shell $(PYTHON_HOST) scripts/mutants.py \
  --table $(PSN_MUTANT_TABLE) rows $(PSN_MUTANT_UNITS) | cut -f1)),psn-mutant-table)

psn-mutants:
	@mkdir -p $(RESULTS_DIR); rm -f $(RESULTS_DIR)/psn-mutants.txt $(PSN_MUTANT_WORK)/results.tsv
	@$(MAKE) --no-print-directory -j $(MUTANT_JOBS) psn-mutants-run || true
	@for check in $(filter psn-mutant-M%,$(PSN_MUTANT_CHECKS)); do \
	    result=$$(awk -F'\t' -v id=$${check#psn-mutant-} '$$1 == id { print $$5 }' \
	      $(PSN_MUTANT_WORK)/results.tsv 2>/dev/null); \
	    case "$$result" in \
	      killed | proved | waived) echo "pass $$check" ;; \
	      *) echo "fail $$check" ;; \
	    esac; \
	  done >> $(RESULTS_DIR)/psn-mutants.txt
	$(call summarize,$(RESULTS_DIR)/psn-mutants.txt,$(PSN_MUTANT_CHECKS),psn-mutants)

psn-mutants-run:
	+scripts/run_mutants.sh -t $(PSN_MUTANT_TABLE) -f $(PSN_F) -w $(PSN_MUTANT_WORK) \
	  -j $(MUTANT_JOBS) $(PSN_MUTANT_UNITS)

.PHONY: psn-mutants psn-mutants-run
