# OpenROAD flow configuration for pl_lbist_top on ASAP7

export PLATFORM = asap7
export DESIGN_NAME = pl_lbist_top
export DESIGN_NICKNAME = pl_lbist

# The repository root is one level above this file, wherever the flow is started from.
SYN_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# Sources in file-list order
# slang needs the packages ahead of the modules that import them, so we keep the order of the
# block's file list and only turn its lines into absolute paths.
SYN_FILE_LIST := $(SYN_ROOT)/rtl/pl_lbist.f
SYN_LIST_LINES := $(shell sed -e 's/\#.*//' -e 's,//.*,,' $(SYN_FILE_LIST))
ifneq ($(filter-out %.sv,$(SYN_LIST_LINES)),)
  $(error $(SYN_FILE_LIST) holds entries other than .sv files: $(filter-out %.sv,$(SYN_LIST_LINES)))
endif
export VERILOG_FILES = $(addprefix $(SYN_ROOT)/,$(SYN_LIST_LINES))
export SDC_FILE = $(SYN_ROOT)/syn/constraints.sdc

# Front end and synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 1
export ABC_CLOCK_PERIOD_IN_PS = 3125

# Leave adders to ABC rather than to the platform's full-adder cells, which chain into slow ripple
# carries.
export ADDER_MAP_FILE :=

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and layout
# At 40% utilization and 0.60 placement density the first detailed-routing pass left about ten
# thousand violations and the router converged slowly. We spread the cells further, because the
# block has setup slack to spare and the router needs room beside each pin.
export CORE_UTILIZATION = 30
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.50
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Timing repair
# Hold is repaired to 20 ps above zero after the clock tree and after global routing, because the
# detailed routes and the final extraction differ from the estimates that the repair works on.
export HOLD_SLACK_MARGIN = 20
