# Repair testbench tests, as name.seed, per build. Every run takes well under a second, so
# each test runs with three seeds.
psn_rtop_seeds = $(foreach test,$(1),$(addprefix $(test).,$(2)))

PSN_RTOP_REPAIR_TESTS := poweron command readback soft scan_active err_magic err_count err_crc \
  err_order err_duplicate err_range err_timeout reset_load node_reset_load auto_command \
  auto_refused refuse_fuse refuse_readback refuse_soft refuse_last command_bits \
  poweron_readback_soft node_reset_readback node_reset_other err_ack_stuck ack_held_last \
  ack_held_timeout ack_rise_edge ack_fall_edge fuse_fail_buffer node_reset_enum \
  node_reset_identify unpaced

PSN_RTOP_WIDE_TESTS := $(call psn_rtop_seeds,node_missing node_not_repair rb_overflow,1 2 3)

PSN_RTOP_TESTS_w16r1 := $(call psn_rtop_seeds,$(PSN_RTOP_REPAIR_TESTS),1 2 3) \
  $(PSN_RTOP_WIDE_TESTS)
PSN_RTOP_TESTS_w32r1 := $(call psn_rtop_seeds,$(PSN_RTOP_REPAIR_TESTS),2 3 4)
PSN_RTOP_TESTS_w16r0 := $(call psn_rtop_seeds,norepair unpaced,1 2 3)
PSN_RTOP_TESTS_w32r0 := $(call psn_rtop_seeds,norepair unpaced,2 3 4)

# The node check and overflow tests need a ring variant and a map of 128 memories, so they
# get their own testbench build. Its map package is generated into the build folder and
# replaces the reference ring's package in the file list.
PSN_RTB_WIDE := $(PSN_BUILD)/rtb_w16r1_wide
PSN_EXTRA_TB_BINARIES += $(PSN_RTB_WIDE)/Vpsn_rtb_top

$(PSN_RTB_WIDE)/Vpsn_rtb_top: $(PSN_RTB_SOURCES) $(PSN_DIR)/dv/rtb/wide_ring.map \
  $(PSN_DIR)/scripts/gen_repair_map.py
	@mkdir -p $(@D); rm -f $@
	@$(PYTHON_HOST) $(PSN_DIR)/scripts/gen_repair_map.py $(PSN_DIR)/dv/rtb/wide_ring.map \
	  $(@D)/psn_repair_map_pkg.sv
	@sed 's#^$(PSN_DIR)/rtl/pkg/psn_repair_map_pkg.sv#$(@D)/psn_repair_map_pkg.sv#' $(PSN_F) \
	  > $(@D)/rtl.f
	@sed 's#^-f $(PSN_F)#-f $(@D)/rtl.f#' $(PSN_DIR)/dv/rtb/files.f > $(@D)/files.f
	+@$(VERILATOR) $(VERILATOR_SIM_FLAGS) -MAKEFLAGS OPT_FAST=$(TB_OPT) \
	  --top-module psn_rtb_top -f $(@D)/files.f $(call psn_params,w16r1) -GRING_VARIANT=1 \
	  -Mdir $(@D) -o Vpsn_rtb_top > $(@D)/build.log 2>&1 \
	  || { tail -40 $(@D)/build.log; echo "psn rtb build w16r1_wide FAILED (build)"; exit 1; }

define psn_rtop_wide_rule
psn-rtop-w16r1-$(1): $(call psn_tb_dep,$(PSN_RTB_WIDE)/Vpsn_rtb_top)
	$$(call psn_run_rtop,w16r1_wide,$(1))
endef
$(foreach test,$(PSN_RTOP_WIDE_TESTS),$(eval $(call psn_rtop_wide_rule,$(test))))
