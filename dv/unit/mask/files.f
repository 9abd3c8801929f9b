rtl/pkg/pl_lbist_pkg.sv
rtl/pl_lbist_mask.sv
dv/unit/mask/tb_mask.sv
