# Wider chain set constant of one compactor output, at the compactor's ports
[design]
top pl_lbist_compactor

[strategy pdr]
use sby
engine abc pdr
xprop off
