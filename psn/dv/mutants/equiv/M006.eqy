# Reset value of the recirculation update flag, at the repair node's ports
[design]
top psn_repair_node
parameter W=16

# The flag is read only while the recirculation runs, and the run's start loads it
[match psn_repair_node]
gold-nomatch recirc_update_r
gold-nomatch recirc_r

[strategy pdr]
use sby
engine abc pdr
