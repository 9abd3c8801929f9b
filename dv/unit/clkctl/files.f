rtl/pkg/pl_lbist_pkg.sv
rtl/pl_lbist_clkctl.sv
dv/unit/clkctl/tb_clkctl.sv
