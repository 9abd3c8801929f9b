rtl/pkg/pl_lbist_pkg.sv
rtl/pkg/pl_lbist_regmap_pkg.sv
rtl/pkg/pl_lbist_tables_pkg.sv
+incdir+dv/model
dv/model/pl_tb_model_pkg.sv
dv/unit/model/tb_model.sv
