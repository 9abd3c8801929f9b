rtl/pkg/pl_lbist_pkg.sv
rtl/pkg/pl_lbist_tables_pkg.sv
rtl/cells/pl_lbist_dist_pipe.sv
rtl/cells/pl_lbist_scan_cell.sv
rtl/cells/pl_lbist_scan_reg.sv
rtl/pl_lbist_compactor.sv
rtl/pl_lbist_clkctl_ctrl.sv
rtl/pl_lbist_clkctl_gate.sv
rtl/pl_lbist_clkctl_lead.sv
rtl/pl_lbist_clkctl.sv
dv/formal/pl_formal_cells.sv
dv/formal/pl_formal_compactor.sv
dv/formal/pl_formal_clkctl.sv
dv/unit/formal/tb_formal.sv
