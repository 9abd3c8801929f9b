# Reset value of the recirculation update flag, at the repair node's ports
[design]
top psn_repair_node
parameter W=16

# The flag is read only while the recirculation runs, and the run's start loads it
[match psn_repair_node]
gold-nomatch recirc_update_r
gold-nomatch recirc_r

# X propagation stays on here. Without it the miter of the frame engine's header partition keeps
# x constants, which the AIGER export refuses.
[strategy pdr]
use sby
engine abc pdr
