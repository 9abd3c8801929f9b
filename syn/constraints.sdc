# Timing constraints for pl_lbist_top (ASAP7 units: ps, fF)

current_design pl_lbist_top

# Clocks
create_clock -name i_clk -period 3125 [get_ports i_clk]
create_clock -name i_tck -period 25000 [get_ports i_tck]

# Neighbour clocks
# The flops outside the ports (APB bridge, partition scan cells, tester channel retiming, TAP
# controller) hang on the same clock trees as the block, at the same depth as its own flops. We
# therefore give their port delays against the clock as it arrives at one leaf flop of the block
# (-reference_pin), not against an ideal edge. After the clock tree step that arrival is the
# propagated insertion delay of the corner being timed, so the neighbours' latency is about
# 250 ps at WC and 140 ps at BC, as the block's own tree is. One fixed source latency on a virtual
# clock served both corners in the previous layout and left outputs short of hold at BC.
# The leaf on i_clk is a flop of the compactor's chain scan-out register, which sits beside the
# chain ports. TCK has one small tree, and any of its flops serves.
proc pl_leaf_clock_pin { clock pattern } {
  set pins {}
  foreach pin [all_registers -clock $clock -clock_pins] {
    set name [get_full_name $pin]
    if { [string match $pattern $name] } {
      lappend pins $name
    }
  }
  if { [llength $pins] == 0 } {
    error "constraints: no register clock pin of $clock matches $pattern"
  }
  return [get_pins [lindex [lsort $pins] 0]]
}
set clk_leaf [pl_leaf_clock_pin i_clk *u_compactor*so_r*]
set tck_leaf [pl_leaf_clock_pin i_tck *]

# Clock domain crossings
# TCK and i_clk come from unrelated sources, and the test data register is the only logic that
# crosses between them. Each request or answer sits on a held bus beside a level that passes a
# two-flop synchronizer, and the far side samples the bus only after it has seen the level. We cap
# every crossing path, bus and level alike, at one i_clk period without clock latency, so a bus
# bit never lags its level by more than a cycle of the two that the far side waits.
set_max_delay -ignore_clock_latency -from [get_clocks i_tck] -to [get_clocks i_clk] 3125
set_max_delay -ignore_clock_latency -from [get_clocks i_clk] -to [get_clocks i_tck] 3125

# Hold across the two clocks has no meaning, because their edges have no fixed relation.
set_false_path -hold -from [get_clocks i_tck] -to [get_clocks i_clk]
set_false_path -hold -from [get_clocks i_clk] -to [get_clocks i_tck]

# Port groups
set clk_inputs [get_ports {i_rst_n i_psel i_penable i_pwrite i_paddr i_pwdata i_pstrb i_pprot
  i_chan_in i_chain_so}]
set clk_outputs [get_ports {o_pready o_prdata o_pslverr o_chan_in_strobe o_chan_in_kind o_chan_out
  o_chan_out_valid o_chain_si o_scan_en o_hold_update o_done o_pass o_fail o_irq o_sig_valid
  o_sig_index o_sig_value}]
set clk_gate_outputs [get_ports o_clk_gate_en]
set tck_inputs [get_ports {i_trst_n i_tdr_select i_tdr_capture i_tdr_shift i_tdr_update}]
set tck_fall_inputs [get_ports i_tdi]
set tck_outputs [get_ports o_tdo]

# Port electrical environment
# Every input is driven by a small buffer, and every output sees a few gate inputs and a short wire.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 4 [all_outputs]

# i_clk ports
# These neighbours (APB bridge, partition scan cells, tester channel retiming) launch from and
# captures into flops. We give the outside 20% of the period (625 ps) for its clock-to-output or
# setup plus the route to the block edge. The minimum input delay is the clock-to-output of the
# fastest ASAP7 flop at the fast corner (about 30 ps) with no wire. The minimum output delay is
# minus the hold time of such a flop, rounded up to 10 ps.
set_input_delay -max 625 -clock i_clk -reference_pin $clk_leaf $clk_inputs
set_input_delay -min 30 -clock i_clk -reference_pin $clk_leaf $clk_inputs
set_output_delay -max 625 -clock i_clk -reference_pin $clk_leaf $clk_outputs
set_output_delay -min -10 -clock i_clk -reference_pin $clk_leaf $clk_outputs

# Clock-gate enables
# Each enable feeds the latch-based clock gate at the root of its domain, not a leaf flop. That
# latch closes on the root edge, about one insertion delay ahead of the leaf edge, so we time these
# four outputs against the ideal clock at the root, with the same 625 ps for the route and the
# gate's setup.
set_output_delay -max 625 -clock i_clk $clk_gate_outputs
set_output_delay -min -10 -clock i_clk $clk_gate_outputs

# i_tck ports
# The TAP controller sits elsewhere on the chip, so we allow it the same 20% of the TCK period
# (5000 ps). The minimum delays follow the same flop figures as on i_clk. The TAP's state and
# control outputs change on the rising edge. TDO is different on both sides, because IEEE 1149.1
# changes TDO on the falling edge. The TAP retimes o_tdo on the falling edge, and i_tdi comes from
# an upstream TDO that changes on the falling edge. Both are therefore half-period paths, timed
# against the falling edge with the same 5000 ps outside.
set_input_delay -max 5000 -clock i_tck -reference_pin $tck_leaf $tck_inputs
set_input_delay -min 30 -clock i_tck -reference_pin $tck_leaf $tck_inputs
set_input_delay -max 5000 -clock i_tck -clock_fall -reference_pin $tck_leaf $tck_fall_inputs
set_input_delay -min 30 -clock i_tck -clock_fall -reference_pin $tck_leaf $tck_fall_inputs
set_output_delay -max 5000 -clock i_tck -clock_fall -reference_pin $tck_leaf $tck_outputs
set_output_delay -min -10 -clock i_tck -clock_fall -reference_pin $tck_leaf $tck_outputs

# Reset
# i_rst_n asserts the block reset at once through the reset synchronizer's output gate and is
# released only through its two flops. Assertion is asynchronous by design and every flop takes
# its reset value at the following edges, so no path from the port is timed.
set_false_path -from [get_ports i_rst_n]
