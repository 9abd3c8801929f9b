rtl/pkg/pl_lbist_pkg.sv
rtl/pl_lbist_clkctl_ctrl.sv
rtl/pl_lbist_clkctl_gate.sv
rtl/pl_lbist_clkctl_lead.sv
rtl/pl_lbist_clkctl.sv
dv/unit/clkctl/tb_clkctl.sv
