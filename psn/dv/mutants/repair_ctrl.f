rtl/wrap/pl_lbist_ram.sv
psn/rtl/pkg/psn_pkg.sv
psn/rtl/pkg/psn_repair_map_pkg.sv
psn/rtl/psn_repair_crc.sv
psn/rtl/psn_repair_check.sv
psn/rtl/psn_repair_expand.sv
psn/rtl/psn_repair_collect.sv
psn/rtl/psn_repair_seq.sv
psn/rtl/psn_repair_ctrl.sv
