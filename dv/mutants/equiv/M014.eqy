# Reset value of the unload pattern position, at the sequencer's ports
[design]
top pl_lbist_seq

# The positions differ only until the first run start, and no capture is issued before it
[match pl_lbist_seq]
gold-nomatch pos_r
gold-nomatch issue_r

[strategy pdr]
use sby
engine abc pdr
xprop off
