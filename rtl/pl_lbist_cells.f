rtl/wrap/pl_lbist_clk_gate.sv
rtl/cells/pl_lbist_dist_pipe.sv
rtl/cells/pl_lbist_scan_cell.sv
rtl/cells/pl_lbist_scan_reg.sv
