[tasks]
latch_prove latch prove
latch_cover latch cover
plain_prove plain prove
plain_cover plain cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 6

[engines]
smtbmc yices

[script]
latch: read_slang -D FORMAL -f rtl/pl_lbist_cells.f pl_formal_cells.sv --top pl_formal_cells -G HOLD_LATCH_EN=1
plain: read_slang -D FORMAL -f rtl/pl_lbist_cells.f pl_formal_cells.sv --top pl_formal_cells -G HOLD_LATCH_EN=0
prep -top pl_formal_cells

[files]
rtl ../../rtl
pl_formal_cells.sv
