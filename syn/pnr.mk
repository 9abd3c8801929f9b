# make pnr: the whole block through the OpenROAD flow to a routed layout, then its sign-off checks

PNR_WORK ?= $(abspath $(BUILD)/pnr)
PNR_CORES ?= 3
PNR_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(PNR_WORK) NUM_CORES=$(PNR_CORES)
PNR_STAGE_DIR := asap7/pl_lbist/base

.PHONY: pnr pnr-report

pnr:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME must name the OpenROAD flow folder"; exit 1; }
	@mkdir -p $(PNR_WORK)
	TMPDIR=/tmp $(PNR_FLOW) finish
	@$(MAKE) --no-print-directory pnr-report PNR_WORK=$(PNR_WORK)

# Checks of a finished layout alone, for example one left by an earlier make pnr
pnr-report:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME must name the OpenROAD flow folder"; exit 1; }
	$(call signoff,$(PNR_FLOW),layout,$(PNR_WORK),$(PNR_WORK)/reports/$(PNR_STAGE_DIR))

# Gate-level checks on the synthesized netlist
# GLS_NETLIST may name another netlist of the default build, such as the layout's 6_final.v.
GLS_BUILD := $(BUILD)/gls
GLS_NETLIST ?= $(SYN_WORK)/results/$(PNR_STAGE_DIR)/1_2_yosys.v
GLS_CELLS = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_LIBERTY = $(filter-out %FAKE.lib,$(wildcard $(FLOW_HOME)/platforms/asap7/lib/NLDM/*RVT_TT*))
GLS_TEST ?= loc_smoke.1
IVERILOG ?= iverilog
VVP ?= vvp

# The tables package holds packed array parameters that Icarus does not read, and the reset
# testbench needs only the widths of the other two.
GLS_RESET_PKGS := rtl/pkg/pl_lbist_pkg.sv rtl/pkg/pl_lbist_regmap_pkg.sv

.PHONY: gls-reset gls-top

$(SYN_WORK)/results/$(PNR_STAGE_DIR)/1_2_yosys.v: $(RTL_SV) syn/config.mk syn/constraints.sdc
	@test -n "$(FLOW_HOME)" || { echo "gls: FLOW_HOME must name the OpenROAD flow folder"; exit 1; }
	@mkdir -p $(SYN_WORK)
	TMPDIR=/tmp $(SYN_FLOW) synth
	@test -f $@

# Icarus from unknown state, with the platform's cell models
gls-reset: $(GLS_NETLIST)
	@test -f $(GLS_CELLS)/empty.v || { echo "gls-reset: no ASAP7 cell models under FLOW_HOME"; exit 1; }
	@mkdir -p $(GLS_BUILD)
	$(IVERILOG) -g2012 -o $(GLS_BUILD)/reset.vvp -s tb_gls_reset $(GLS_RESET_PKGS) \
	  dv/gls/tb_gls_reset.sv $(GLS_NETLIST) $(wildcard $(GLS_CELLS)/*RVT*.v) $(GLS_CELLS)/empty.v \
	  > $(GLS_BUILD)/reset_build.log 2>&1 || { tail -20 $(GLS_BUILD)/reset_build.log; exit 1; }
	@$(VVP) -n $(GLS_BUILD)/reset.vvp > $(GLS_BUILD)/reset.log 2>&1; rc=$$?; tail -4 $(GLS_BUILD)/reset.log; \
	  if [ $$rc -eq 0 ] && grep -q '^TEST PASSED' $(GLS_BUILD)/reset.log; then echo "gls-reset passed"; \
	  else echo "gls-reset FAILED (exit $$rc)"; exit 1; fi

# Verilator gets the cells from their Liberty functions, flattened into ordinary flops and gates,
# instead of the platform's UDP-based models, so every flop is a plain clocked process.
$(GLS_BUILD)/pl_lbist_top_gates.v: $(GLS_NETLIST)
	@test -n "$(GLS_LIBERTY)" || { echo "gls-top: no ASAP7 Liberty files under FLOW_HOME"; exit 1; }
	@mkdir -p $(GLS_BUILD)
	$(YOSYS) -q -l $(GLS_BUILD)/gates.log -p "read_liberty -ignore_miss_func $(GLS_LIBERTY); \
	  read_verilog $(GLS_NETLIST); hierarchy -check -top pl_lbist_top; flatten; \
	  rename pl_lbist_top pl_lbist_top_gates; write_verilog -noattr $@"

# The testbench's own file list, with the netlist and its shell in place of the block's RTL
$(GLS_BUILD)/files.f: dv/tb/files.f $(BLOCK_F)
	@mkdir -p $(GLS_BUILD)
	{ grep '^rtl/pkg/' $(BLOCK_F); grep -v '^-f $(BLOCK_F)$$' dv/tb/files.f; \
	  echo dv/gls/pl_lbist_top_shell.sv; echo $(GLS_BUILD)/pl_lbist_top_gates.v; } > $@

$(GLS_BUILD)/Vtb_top: $(GLS_BUILD)/files.f $(GLS_BUILD)/pl_lbist_top_gates.v \
  dv/gls/pl_lbist_top_shell.sv $(wildcard dv/tb/*.sv dv/tb/*.svh dv/model/*.sv dv/model/*.svh \
  dv/demo/*.sv rtl/pkg/*.sv rtl/cells/*.sv rtl/wrap/*.sv)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) --top-module tb_top -f $(GLS_BUILD)/files.f \
	  -Mdir $(GLS_BUILD)/obj -o ../Vtb_top > $(GLS_BUILD)/build.log 2>&1 \
	  || { tail -40 $(GLS_BUILD)/build.log; echo "gls-top FAILED (build)"; exit 1; }

gls-top: $(GLS_BUILD)/Vtb_top $(DEMO_NETLIST) $(VENV)/.stamp
	@name=$(word 1,$(subst ., ,$(GLS_TEST))); seed=$(word 2,$(subst ., ,$(GLS_TEST))); \
	  seed=$${seed:-1}; mkdir -p $(GLS_BUILD)/run/$$name.$$seed; \
	  cd $(GLS_BUILD)/run/$$name.$$seed && $(CURDIR)/$(GLS_BUILD)/Vtb_top +verilator+rand+reset+2 \
	  +verilator+seed+$$seed +TEST=$$name +SEED=$$seed +ROOT=$(CURDIR) \
	  +PYTHON=$(CURDIR)/$(PYTHON) +NETLIST=$(CURDIR)/$(DEMO_NETLIST) > run.log 2>&1; rc=$$?; \
	  tail -3 run.log; \
	  if [ $$rc -eq 0 ] && grep -q '^TEST PASSED' run.log; then echo "gls-top $$name seed $$seed passed"; \
	  else echo "gls-top $$name seed $$seed FAILED (exit $$rc)"; exit 1; fi
