rtl/wrap/pl_lbist_sync2.sv
rtl/wrap/pl_lbist_rst_sync.sv
rtl/wrap/pl_lbist_clk_gate.sv
rtl/wrap/pl_lbist_ram.sv
rtl/cells/pl_lbist_dist_pipe.sv
rtl/cells/pl_lbist_scan_cell.sv
rtl/cells/pl_lbist_scan_reg.sv
dv/unit/cells/tb_cells.sv
dv/demo/pl_demo_pkg.sv
dv/tb/pl_tb_scan_capture.sv
