[tasks]
detect_prove detect prove
detect_cover detect cover
masked_prove masked prove
masked_cover masked cover

[options]
prove: mode prove
prove: depth 10
cover: mode cover
cover: depth 8

[engines]
smtbmc yices

[script]
detect: read_slang -D FORMAL -f rtl/pl_lbist.f pl_formal_compactor.sv --top pl_formal_compactor -G MASKED_ONLY=0
masked: read_slang -D FORMAL -f rtl/pl_lbist.f pl_formal_compactor.sv --top pl_formal_compactor -G MASKED_ONLY=1
prep -top pl_formal_compactor

[files]
rtl ../../rtl
pl_formal_compactor.sv
