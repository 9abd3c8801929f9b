psn/rtl/pkg/psn_pkg.sv
psn/rtl/psn_repair_node.sv
