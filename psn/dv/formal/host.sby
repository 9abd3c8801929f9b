[tasks]
credit_prove prove
credit_cover cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 30

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -f files.f psn_formal_host.sv --top psn_formal_host 
prep -top psn_formal_host

[files]
rtl/wrap ../../../rtl/wrap
psn/rtl ../../rtl
files.f
psn_formal_host.sv
