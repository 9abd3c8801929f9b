rtl/pkg/pl_lbist_pkg.sv
rtl/pkg/pl_lbist_tables_pkg.sv
rtl/pl_lbist_compactor.sv
dv/unit/compactor/tb_compactor.sv
