rtl/pkg/pl_lbist_pkg.sv
rtl/pkg/pl_lbist_regmap_pkg.sv
rtl/wrap/pl_lbist_sync2.sv
rtl/wrap/pl_lbist_ram.sv
rtl/wrap/pl_lbist_rst_sync.sv
rtl/pl_lbist_tdr.sv
rtl/pl_lbist_regs_arb.sv
rtl/pl_lbist_regs_ckpt.sv
rtl/pl_lbist_regs.sv
dv/unit/regs/tb_regs_model_pkg.sv
dv/unit/regs/tb_regs.sv
dv/unit/regs/tb_regs_header.cpp
