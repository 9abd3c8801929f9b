--timescale 1ps/1ps
+incdir+psn/dv/tb
+incdir+psn/dv/model
-f psn/rtl/psn.f
psn/dv/model/psn_model_pkg.sv
psn/dv/tb/psn_tb_if.sv
psn/dv/tb/psn_tb_pkg.sv
psn/dv/tb/psn_tb_top.sv
