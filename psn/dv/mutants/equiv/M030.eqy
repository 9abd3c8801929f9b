# Idle read address of the readback staging memory, at the record collector's ports
[design]
top psn_repair_collect
parameter W=16

[strategy pdr]
use sby
engine abc pdr
xprop off
