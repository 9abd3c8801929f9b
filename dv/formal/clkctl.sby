[tasks]
loc_bmc loc bmc
los_bmc los bmc
es_bmc es bmc

[options]
mode bmc
depth 40

[engines]
abc bmc3

[script]
loc_bmc: read_slang -D FORMAL pl_lbist_pkg.sv pl_lbist_dist_pipe.sv pl_lbist_clkctl_ctrl.sv pl_lbist_clkctl_gate.sv pl_lbist_clkctl_lead.sv pl_lbist_clkctl.sv pl_formal_clkctl.sv --top pl_formal_clkctl -G MODE_PLUS_ONE=1 -G DIVIDER=1 -G CHAIN_LEN=5 -G PATTERNS=1 -G TOPUP_FREE=0
los_bmc: read_slang -D FORMAL pl_lbist_pkg.sv pl_lbist_dist_pipe.sv pl_lbist_clkctl_ctrl.sv pl_lbist_clkctl_gate.sv pl_lbist_clkctl_lead.sv pl_lbist_clkctl.sv pl_formal_clkctl.sv --top pl_formal_clkctl -G MODE_PLUS_ONE=2 -G DIVIDER=1 -G CHAIN_LEN=5 -G PATTERNS=1 -G TOPUP_FREE=0
es_bmc: read_slang -D FORMAL pl_lbist_pkg.sv pl_lbist_dist_pipe.sv pl_lbist_clkctl_ctrl.sv pl_lbist_clkctl_gate.sv pl_lbist_clkctl_lead.sv pl_lbist_clkctl.sv pl_formal_clkctl.sv --top pl_formal_clkctl -G MODE_PLUS_ONE=3 -G DIVIDER=1 -G CHAIN_LEN=5 -G PATTERNS=1 -G TOPUP_FREE=0
prep -top pl_formal_clkctl

[files]
../../rtl/pkg/pl_lbist_pkg.sv
../../rtl/cells/pl_lbist_dist_pipe.sv
../../rtl/pl_lbist_clkctl_ctrl.sv
../../rtl/pl_lbist_clkctl_gate.sv
../../rtl/pl_lbist_clkctl_lead.sv
../../rtl/pl_lbist_clkctl.sv
pl_formal_clkctl.sv
