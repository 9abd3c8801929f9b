# OpenROAD flow configuration of one scan-network top on ASAP7, chosen by PSN_TOP

export PLATFORM = asap7

# The repository root is two levels above this file, wherever the flow is started from.
PSN_SYN_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

PSN_TOP ?= psn_host_top
export DESIGN_NAME = $(PSN_TOP)
export DESIGN_NICKNAME = $(PSN_TOP)

# Sources in file-list order, with the packages first
PSN_SYN_LIST_LINES := $(shell sed -e 's/\#.*//' -e 's,//.*,,' $(PSN_SYN_ROOT)/psn/rtl/psn.f)
ifneq ($(filter-out %.sv,$(PSN_SYN_LIST_LINES)),)
  $(error psn/rtl/psn.f holds entries other than .sv files: $(filter-out %.sv,$(PSN_SYN_LIST_LINES)))
endif
export VERILOG_FILES = $(addprefix $(PSN_SYN_ROOT)/,$(PSN_SYN_LIST_LINES))
export SDC_FILE = $(PSN_SYN_ROOT)/psn/syn/constraints.sdc

# Front end and synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 1
export ABC_CLOCK_PERIOD_IN_PS = 2500
export ADDER_MAP_FILE :=

# The repair controller's buffer of 256 words is 8,192 bits of flops. We keep it in flops rather
# than the platform's RAM macro of that shape, which has no simulation model, so the flow must
# accept a memory of that size.
export SYNTH_MEMORY_MAX_BITS = 8192

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
export CORE_UTILIZATION = 30
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.50
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*
