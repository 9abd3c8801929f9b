# Repair testbench tests, as name.seed, per build

PSN_RTOP_WIDE_TESTS := node_missing.1 node_not_repair.1 rb_overflow.1

PSN_RTOP_TESTS_w16r1 := poweron.1 poweron.2 command.1 readback.1 soft.1 scan_active.1 \
  err_magic.1 err_count.1 err_crc.1 err_order.1 err_duplicate.1 err_range.1 err_timeout.1 \
  reset_load.1 reset_load.2 unpaced.1 $(PSN_RTOP_WIDE_TESTS)
PSN_RTOP_TESTS_w32r1 := poweron.3 command.2 readback.2 soft.2 scan_active.2 err_magic.2 \
  err_count.2 err_crc.2 err_order.2 err_duplicate.2 err_range.2 err_timeout.2 reset_load.3 \
  unpaced.2
PSN_RTOP_TESTS_w16r0 := norepair.1 unpaced.3
PSN_RTOP_TESTS_w32r0 := norepair.2 unpaced.4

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
