--timescale 1ps/1ps
+incdir+dv/tb
+incdir+dv/model
-f rtl/pl_lbist.f
-f rtl/pl_lbist_cells.f
-f dv/demo/files.f
dv/model/pl_tb_model_pkg.sv
dv/tb/pl_tb_if.sv
dv/tb/pl_tb_pkg.sv
dv/tb/pl_tb_model_chains.sv
dv/tb/pl_tb_cell_checkers.sv
dv/tb/pl_tb_scan_capture.sv
dv/tb/tb_top.sv
