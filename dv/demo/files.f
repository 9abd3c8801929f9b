dv/demo/pl_demo_pkg.sv
dv/demo/pl_demo_sram.sv
dv/demo/pl_demo_bank_group.sv
dv/demo/pl_demo_sched.sv
dv/demo/pl_demo_front.sv
dv/demo/pl_demo_logic.sv
dv/demo/pl_demo_partition.sv
