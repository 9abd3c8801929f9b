rtl/wrap/pl_lbist_sync2.sv
rtl/wrap/pl_lbist_rst_sync.sv
rtl/wrap/pl_lbist_clk_gate.sv
rtl/wrap/pl_lbist_ram.sv
psn/rtl/pkg/psn_pkg.sv
psn/rtl/pkg/psn_repair_map_pkg.sv
psn/rtl/psn_fifo.sv
psn/rtl/psn_frame_engine.sv
psn/rtl/psn_scan_slice.sv
psn/rtl/psn_scan_capture.sv
psn/rtl/psn_scan_node.sv
psn/rtl/psn_bus_stage.sv
psn/rtl/psn_repair_node.sv
psn/rtl/psn_test_clock_cell.sv
psn/rtl/psn_repair_check.sv
psn/rtl/psn_repair_ctrl.sv
psn/rtl/psn_repair_crc.sv
psn/rtl/psn_repair_seq.sv
psn/rtl/psn_repair_expand.sv
psn/rtl/psn_repair_collect.sv
psn/rtl/psn_host_admit.sv
psn/rtl/psn_host_return.sv
psn/rtl/psn_host_regs.sv
psn/rtl/psn_host_top.sv
psn/rtl/psn_ring.sv
