psn/rtl/pkg/psn_pkg.sv
psn/rtl/psn_frame_engine.sv
psn/rtl/psn_scan_slice.sv
psn/rtl/psn_scan_capture.sv
psn/rtl/psn_scan_node.sv
psn/rtl/psn_bus_stage.sv
