rtl/pkg/pl_lbist_pkg.sv
rtl/pkg/pl_lbist_tables_pkg.sv
rtl/pl_lbist_prpg.sv
dv/unit/prpg/tb_prpg.sv
