# Wider repair node identity constant, at the repair sequencer's ports
[design]
top psn_repair_seq

[strategy pdr]
use sby
engine abc pdr
xprop off
