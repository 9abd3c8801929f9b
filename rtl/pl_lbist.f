rtl/pkg/pl_lbist_pkg.sv
rtl/pkg/pl_lbist_regmap_pkg.sv
rtl/pkg/pl_lbist_tables_pkg.sv
rtl/wrap/pl_lbist_sync2.sv
rtl/wrap/pl_lbist_rst_sync.sv
rtl/wrap/pl_lbist_ram.sv
rtl/pl_lbist_tdr.sv
rtl/pl_lbist_regs_arb.sv
rtl/pl_lbist_regs_ckpt.sv
rtl/pl_lbist_regs.sv
rtl/pl_lbist_cfg_check.sv
rtl/pl_lbist_seq.sv
rtl/pl_lbist_clkctl_ctrl.sv
rtl/pl_lbist_clkctl_gate.sv
rtl/pl_lbist_clkctl_lead.sv
rtl/pl_lbist_clkctl.sv
rtl/pl_lbist_prpg.sv
rtl/pl_lbist_mask.sv
rtl/pl_lbist_compactor.sv
rtl/pl_lbist_top.sv
