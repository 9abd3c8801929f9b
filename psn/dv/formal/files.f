rtl/wrap/pl_lbist_sync2.sv
rtl/wrap/pl_lbist_rst_sync.sv
rtl/wrap/pl_lbist_ram.sv
psn/rtl/pkg/psn_pkg.sv
psn/rtl/psn_fifo.sv
psn/rtl/psn_frame_engine.sv
psn/rtl/psn_scan_slice.sv
psn/rtl/psn_scan_capture.sv
psn/rtl/psn_scan_node.sv
psn/rtl/psn_host_admit.sv
psn/rtl/psn_host_return.sv
psn/rtl/psn_host_regs.sv
psn/rtl/psn_host_top.sv
