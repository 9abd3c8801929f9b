rtl/pkg/pl_lbist_pkg.sv
rtl/pl_lbist_cfg_check.sv
rtl/pl_lbist_seq.sv
dv/unit/seq/tb_seq_ref_pkg.sv
dv/unit/seq/tb_seq_clkctl.sv
dv/unit/seq/tb_seq.sv
