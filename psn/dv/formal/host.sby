[tasks]
credit_prove prove
credit_cover cover
credit_w32_prove prove w32
credit_w32_cover cover w32

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 30

[engines]
smtbmc yices

[script]
~w32: read_slang -D FORMAL -f files.f psn_formal_host.sv --top psn_formal_host
w32: read_slang -D FORMAL -f files.f psn_formal_host.sv --top psn_formal_host -G W=32
prep -top psn_formal_host

[files]
rtl/wrap ../../../rtl/wrap
psn/rtl ../../rtl
files.f
psn_formal_host.sv
