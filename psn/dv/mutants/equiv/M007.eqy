# Reset value of the sequencer's word index, at the repair sequencer's ports
[design]
top psn_repair_seq
parameter W=16

# The index is read only while a frame is sent, and every way into sending sets it
[match psn_repair_seq]
gold-nomatch word_r
gold-nomatch phase_r

[strategy pdr]
use sby
engine abc pdr
xprop off
