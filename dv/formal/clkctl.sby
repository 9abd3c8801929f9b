[tasks]
loc_prove prove
los_prove prove
es_prove prove
loc_pair_bmc pair
los_pair_bmc pair
es_pair_bmc pair
loc_pair_reach reach
los_pair_reach reach
es_pair_reach reach

[options]
prove: mode prove
prove: depth 3
pair: mode bmc
reach: mode bmc
loc_pair_bmc: depth 72
los_pair_bmc: depth 69
es_pair_bmc: depth 92
loc_pair_reach: depth 72
los_pair_reach: depth 69
es_pair_reach: depth 92

[engines]
prove: smtbmc bitwuzla
pair: abc bmc3
reach: abc bmc3

[script]
loc_prove: read_slang -D FORMAL -f rtl/pl_lbist.f -f rtl/pl_lbist_cells.f pl_formal_clkctl.sv --top pl_formal_clkctl -G MODE_PLUS_ONE=1 -G PATTERNS_MAX=0
los_prove: read_slang -D FORMAL -f rtl/pl_lbist.f -f rtl/pl_lbist_cells.f pl_formal_clkctl.sv --top pl_formal_clkctl -G MODE_PLUS_ONE=2 -G PATTERNS_MAX=0
es_prove: read_slang -D FORMAL -f rtl/pl_lbist.f -f rtl/pl_lbist_cells.f pl_formal_clkctl.sv --top pl_formal_clkctl -G MODE_PLUS_ONE=3 -G PATTERNS_MAX=0
loc_pair_bmc: read_slang -D FORMAL -f rtl/pl_lbist.f -f rtl/pl_lbist_cells.f pl_formal_clkctl.sv --top pl_formal_clkctl -G MODE_PLUS_ONE=1 -G DIVIDER_MAX=2 -G CHAIN_LEN_MAX=5 -G PATTERNS_MIN=2 -G TOPUP_FREE=0 -G PRESET_WINDOW=1 -G CHECKS=3
los_pair_bmc: read_slang -D FORMAL -f rtl/pl_lbist.f -f rtl/pl_lbist_cells.f pl_formal_clkctl.sv --top pl_formal_clkctl -G MODE_PLUS_ONE=2 -G DIVIDER_MAX=2 -G CHAIN_LEN_MAX=5 -G PATTERNS_MIN=2 -G TOPUP_FREE=0 -G PRESET_WINDOW=1 -G CHECKS=3
es_pair_bmc: read_slang -D FORMAL -f rtl/pl_lbist.f -f rtl/pl_lbist_cells.f pl_formal_clkctl.sv --top pl_formal_clkctl -G MODE_PLUS_ONE=3 -G DIVIDER_MAX=2 -G CHAIN_LEN_MAX=5 -G PATTERNS_MIN=2 -G TOPUP_FREE=0 -G PRESET_WINDOW=1 -G CHECKS=3
loc_pair_reach: read_slang -D FORMAL -f rtl/pl_lbist.f -f rtl/pl_lbist_cells.f pl_formal_clkctl.sv --top pl_formal_clkctl -G MODE_PLUS_ONE=1 -G DIVIDER_MAX=2 -G CHAIN_LEN_MAX=5 -G PATTERNS_MIN=2 -G TOPUP_FREE=0 -G PRESET_WINDOW=1 -G CHECKS=0 -G REACH=1
los_pair_reach: read_slang -D FORMAL -f rtl/pl_lbist.f -f rtl/pl_lbist_cells.f pl_formal_clkctl.sv --top pl_formal_clkctl -G MODE_PLUS_ONE=2 -G DIVIDER_MAX=2 -G CHAIN_LEN_MAX=5 -G PATTERNS_MIN=2 -G TOPUP_FREE=0 -G PRESET_WINDOW=1 -G CHECKS=0 -G REACH=1
es_pair_reach: read_slang -D FORMAL -f rtl/pl_lbist.f -f rtl/pl_lbist_cells.f pl_formal_clkctl.sv --top pl_formal_clkctl -G MODE_PLUS_ONE=3 -G DIVIDER_MAX=2 -G CHAIN_LEN_MAX=5 -G PATTERNS_MIN=2 -G TOPUP_FREE=0 -G PRESET_WINDOW=1 -G CHECKS=0 -G REACH=1
prep -top pl_formal_clkctl

[files]
rtl ../../rtl
pl_formal_clkctl.sv
