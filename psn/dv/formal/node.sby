[tasks]
bus8_prove bus8 prove
bus16_prove bus16 prove
settle8_prove settle8 prove
cover8_cover cover8 cover
load_reach load reach
capture_reach capture reach
handshake_reach handshake reach
bus8_w32_prove bus8_w32 prove
bus16_w32_prove bus16_w32 prove
settle8_w32_prove settle8_w32 prove
cover8_w32_cover cover8_w32 cover
load_w32_reach load_w32 reach
capture_w32_reach capture_w32 reach
handshake_w32_reach handshake_w32 reach

[options]
prove: mode prove
bus8: depth 12
bus16: depth 12
settle8: depth 16
bus8_w32: depth 12
bus16_w32: depth 12
settle8_w32: depth 16
cover: mode cover
cover: depth 14
reach: mode bmc
load_reach: depth 56
capture_reach: depth 44
handshake_reach: depth 52
load_w32_reach: depth 56
capture_w32_reach: depth 44
handshake_w32_reach: depth 52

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
bus8_w32: read_slang -D FORMAL -f files.f psn_formal_node.sv --top psn_formal_node -G N_CH=8 -G CHECKS=1 -G W=32
bus16_w32: read_slang -D FORMAL -f files.f psn_formal_node.sv --top psn_formal_node -G N_CH=16 -G CHECKS=1 -G W=32
settle8_w32: read_slang -D FORMAL -f files.f psn_formal_node.sv --top psn_formal_node -G N_CH=8 -G CHECKS=2 -G W=32
cover8_w32: read_slang -D FORMAL -f files.f psn_formal_node.sv --top psn_formal_node -G N_CH=8 -G CHECKS=0 -G W=32
load_w32: read_slang -D FORMAL -f files.f psn_formal_node.sv --top psn_formal_node -G N_CH=8 -G CHECKS=0 -G REACH=1 -G W=32
capture_w32: read_slang -D FORMAL -f files.f psn_formal_node.sv --top psn_formal_node -G N_CH=8 -G CHECKS=0 -G REACH=2 -G W=32
handshake_w32: read_slang -D FORMAL -f files.f psn_formal_node.sv --top psn_formal_node -G N_CH=8 -G CHECKS=0 -G REACH=3 -G W=32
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
