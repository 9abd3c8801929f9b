rtl/wrap/pl_lbist_sync2.sv
rtl/wrap/pl_lbist_rst_sync.sv
psn/rtl/pkg/psn_pkg.sv
psn/rtl/psn_frame_engine.sv
psn/rtl/psn_repair_node.sv
psn/dv/unit/repair_node/repair_node_bench.sv
psn/dv/unit/repair_node/tb_repair_node.sv
