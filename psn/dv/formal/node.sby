[tasks]
bus8_prove bus8 prove
bus16_prove bus16 prove
settle8_prove settle8 prove
cover8_cover cover8 cover
load_reach load reach
capture_reach capture reach
handshake_reach handshake reach

[options]
prove: mode prove
bus8: depth 12
bus16: depth 12
settle8: depth 16
cover: mode cover
cover: depth 14
reach: mode bmc
load_reach: depth 56
capture_reach: depth 44
handshake_reach: depth 52

[engines]
prove: smtbmc yices
cover: smtbmc yices
reach: abc bmc3

[script]
bus8: read_slang -D FORMAL -f files.f psn_formal_node.sv --top psn_formal_node -G N_CH=8 -G CHECKS=1
bus16: read_slang -D FORMAL -f files.f psn_formal_node.sv --top psn_formal_node -G N_CH=16 -G CHECKS=1
settle8: read_slang -D FORMAL -f files.f psn_formal_node.sv --top psn_formal_node -G N_CH=8 -G CHECKS=2
cover8: read_slang -D FORMAL -f files.f psn_formal_node.sv --top psn_formal_node -G N_CH=8 -G CHECKS=0
load: read_slang -D FORMAL -f files.f psn_formal_node.sv --top psn_formal_node -G N_CH=8 -G CHECKS=0 -G REACH=1
capture: read_slang -D FORMAL -f files.f psn_formal_node.sv --top psn_formal_node -G N_CH=8 -G CHECKS=0 -G REACH=2
handshake: read_slang -D FORMAL -f files.f psn_formal_node.sv --top psn_formal_node -G N_CH=8 -G CHECKS=0 -G REACH=3
prep -top psn_formal_node
reach: flatten
reach: memory_map
reach: techmap
reach: opt -fast
reach: setundef -zero

[files]
rtl/wrap ../../../rtl/wrap
psn/rtl ../../rtl
files.f
psn_formal_node.sv
