rtl/wrap/pl_lbist_sync2.sv
rtl/wrap/pl_lbist_rst_sync.sv
psn/rtl/pkg/psn_pkg.sv
psn/rtl/psn_frame_engine.sv
psn/rtl/psn_scan_slice.sv
psn/rtl/psn_scan_capture.sv
psn/rtl/psn_scan_node.sv
psn/dv/unit/scan_node/scan_node_bench.sv
psn/dv/unit/scan_node/tb_scan_node.sv
