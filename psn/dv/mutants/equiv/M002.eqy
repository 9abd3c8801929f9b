# Wider FUSE_TIMEOUT slice in the host registers, at the registers' ports
[design]
top psn_host_regs
parameter W=16

[strategy pdr]
use sby
engine abc pdr
xprop off
