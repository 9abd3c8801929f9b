# Wrapped demonstrator partition with test mode off against the functional partition

[options]
splitnets off

[gold]
read_slang -D SYNTHESIS -f rtl/pl_lbist_cells.f -f dv/demo/files.f dv/demo/pl_demo_partition_func.sv dv/formal/equiv/pl_equiv_gold.sv --top pl_equiv_gold
hierarchy -top pl_equiv_gold
proc
flatten
setattr -set keep 1 w:u_partition.state_r

[gate]
read_slang -D SYNTHESIS -f rtl/pl_lbist_cells.f -f dv/demo/files.f dv/formal/equiv/pl_equiv_gate.sv --top pl_equiv_gate
hierarchy -top pl_equiv_gate
proc
flatten

# Assumption: every clock-gate enable latch holds 1. The latch is transparent while i_clk is low
# and its input is tied high, so it holds 1 at every rising edge whatever it powered up with.
setattr -set init 1'1 w:u_partition.g_domain*.u_clk_gate.en_latched

# Assumption: the distribution pipelines hold their reset values, scan enable 0 and hold update 1.
# Their inputs are tied to the same values, so this holds from the first reset edge, or after
# SE_PIPE_STAGES and HU_PIPE_STAGES cycles without a reset.
setattr -set init 2'b00 w:u_partition.g_domain*.u_se_pipe.stage_r
setattr -set init 2'b11 w:u_partition.g_domain*.u_hu_pipe.stage_r

setattr -set keep 1 w:u_partition.state_q

[script]
opt
memory_collect
memory_map
opt -full

# No latch may be left and every flop must run on i_clk. eqy moves all flops onto one global
# clock without looking at their clock pins, so a surviving gated clock would go unnoticed.
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$ff
select -set clocks t:* %ci1:+[CLK] w:* %i
select -assert-none @clocks w:i_clk %d

# Keep only the names that are matched. Purging also gives a net shared by a state bit and
# o_dram_cmd the same driver name in both designs, which eqy needs to cut them alike.
rename -hide w:* w:i_* w:o_* w:u_partition.state_r w:u_partition.state_q w:u_partition.u_sram.mem* %u %u %u %u %d
opt_clean -purge
stat
rename -top pl_equiv

[match pl_equiv]
nodefault
gold-match i_*
gold-match o_*
gold-match u_partition.state_r u_partition.state_q
gold-match u_partition.u_sram.mem*

# Use sby rather than sat, because sat proved partitions with a planted logic change that sby
# catches at once.
[strategy sby]
use sby
engine smtbmc yices
depth 5
