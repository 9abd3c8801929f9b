[tasks]
loc_bmc one
los_bmc one
es_bmc one
loc_pair_bmc pair
los_pair_bmc pair
es_pair_bmc pair
loc_pair_reach reach
los_pair_reach reach
es_pair_reach reach

[options]
one: mode bmc
loc_bmc: depth 38
los_bmc: depth 38
es_bmc: depth 39
pair: mode bmc
reach: mode bmc
loc_pair_bmc: depth 72
los_pair_bmc: depth 69
es_pair_bmc: depth 92
loc_pair_reach: depth 72
los_pair_reach: depth 69
es_pair_reach: depth 92

[engines]
one: abc bmc3
pair: abc bmc3
reach: abc bmc3

[script]
loc_bmc: read_slang -D FORMAL -f rtl/pl_lbist.f -f rtl/pl_lbist_cells.f pl_formal_clkctl.sv --top pl_formal_clkctl -G MODE_PLUS_ONE=1 -G DIVIDER_MAX=1 -G CHAIN_LEN_MAX=5 -G TOPUP_FREE=0
los_bmc: read_slang -D FORMAL -f rtl/pl_lbist.f -f rtl/pl_lbist_cells.f pl_formal_clkctl.sv --top pl_formal_clkctl -G MODE_PLUS_ONE=2 -G DIVIDER_MAX=1 -G CHAIN_LEN_MAX=5 -G TOPUP_FREE=0
es_bmc: read_slang -D FORMAL -f rtl/pl_lbist.f -f rtl/pl_lbist_cells.f pl_formal_clkctl.sv --top pl_formal_clkctl -G MODE_PLUS_ONE=3 -G DIVIDER_MAX=1 -G CHAIN_LEN_MAX=5 -G TOPUP_FREE=0
loc_pair_bmc: read_slang -D FORMAL -f rtl/pl_lbist.f -f rtl/pl_lbist_cells.f pl_formal_clkctl.sv --top pl_formal_clkctl -G MODE_PLUS_ONE=1 -G DIVIDER_MAX=2 -G CHAIN_LEN_MAX=5 -G PATTERNS_MIN=2 -G TOPUP_FREE=0 -G PRESET_WINDOW=1
los_pair_bmc: read_slang -D FORMAL -f rtl/pl_lbist.f -f rtl/pl_lbist_cells.f pl_formal_clkctl.sv --top pl_formal_clkctl -G MODE_PLUS_ONE=2 -G DIVIDER_MAX=2 -G CHAIN_LEN_MAX=5 -G PATTERNS_MIN=2 -G TOPUP_FREE=0 -G PRESET_WINDOW=1
es_pair_bmc: read_slang -D FORMAL -f rtl/pl_lbist.f -f rtl/pl_lbist_cells.f pl_formal_clkctl.sv --top pl_formal_clkctl -G MODE_PLUS_ONE=3 -G DIVIDER_MAX=2 -G CHAIN_LEN_MAX=5 -G PATTERNS_MIN=2 -G TOPUP_FREE=0 -G PRESET_WINDOW=1
loc_pair_reach: read_slang -D FORMAL -f rtl/pl_lbist.f -f rtl/pl_lbist_cells.f pl_formal_clkctl.sv --top pl_formal_clkctl -G MODE_PLUS_ONE=1 -G DIVIDER_MAX=2 -G CHAIN_LEN_MAX=5 -G PATTERNS_MIN=2 -G TOPUP_FREE=0 -G PRESET_WINDOW=1 -G CHECKS=0 -G REACH=1
los_pair_reach: read_slang -D FORMAL -f rtl/pl_lbist.f -f rtl/pl_lbist_cells.f pl_formal_clkctl.sv --top pl_formal_clkctl -G MODE_PLUS_ONE=2 -G DIVIDER_MAX=2 -G CHAIN_LEN_MAX=5 -G PATTERNS_MIN=2 -G TOPUP_FREE=0 -G PRESET_WINDOW=1 -G CHECKS=0 -G REACH=1
es_pair_reach: read_slang -D FORMAL -f rtl/pl_lbist.f -f rtl/pl_lbist_cells.f pl_formal_clkctl.sv --top pl_formal_clkctl -G MODE_PLUS_ONE=3 -G DIVIDER_MAX=2 -G CHAIN_LEN_MAX=5 -G PATTERNS_MIN=2 -G TOPUP_FREE=0 -G PRESET_WINDOW=1 -G CHECKS=0 -G REACH=1
prep -top pl_formal_clkctl

[files]
rtl ../../rtl
pl_formal_clkctl.sv
