rtl/cells/pl_lbist_scan_cell.sv
rtl/cells/pl_lbist_scan_reg.sv
rtl/cells/pl_lbist_dist_pipe.sv
rtl/wrap/pl_lbist_clk_gate.sv
dv/demo/pl_demo_pkg.sv
dv/demo/pl_demo_sram.sv
dv/demo/pl_demo_bank_group.sv
dv/demo/pl_demo_sched.sv
dv/demo/pl_demo_front.sv
dv/demo/pl_demo_logic.sv
dv/demo/pl_demo_partition.sv
dv/unit/demo/tb_demo.sv
