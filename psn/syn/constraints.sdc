# Timing constraints of a scan-network top (ASAP7 units: ps, fF)

# Network clock, 400 MHz
create_clock -name i_clk -period 2500 [get_ports i_clk]

# Neighbour clock
# The flops beyond every port (the previous and next node or stage, the tester retiming, the APB
# bridge, the stream engine, the fuse array and the core's scan cells) hang on the same clock
# tree as the top's own flops. Port delays are therefore given against the clock at one leaf flop
# of the top (-reference_pin), so the neighbours' insertion delay follows the corner being timed.
proc psn_leaf_clock_pin {} {
  set pins {}
  foreach pin [all_registers -clock i_clk -clock_pins] {
    lappend pins [get_full_name $pin]
  }
  if { [llength $pins] == 0 } {
    error "constraints: no register clock pin on i_clk"
  }
  return [get_pins [lindex [lsort $pins] 0]]
}
set clk_leaf [psn_leaf_clock_pin]

# Port electrical environment
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 4 [all_outputs]

# Port delays
# Every neighbour launches from and captures into flops, and a bus neighbour sits next to the
# port. We give the outside 20% of the period (500 ps) for its clock-to-output or setup and the
# route to the port. The minimum input delay is the clock-to-output of the fastest ASAP7 flop at
# the fast corner (about 30 ps) with no wire, and the minimum output delay minus the hold time of
# such a flop.
set_input_delay -max 500 -clock i_clk -reference_pin $clk_leaf [all_inputs -no_clocks]
set_input_delay -min 30 -clock i_clk -reference_pin $clk_leaf [all_inputs -no_clocks]
set_output_delay -max 500 -clock i_clk -reference_pin $clk_leaf [all_outputs]
set_output_delay -min -10 -clock i_clk -reference_pin $clk_leaf [all_outputs]

# Reset
# i_rst_n asserts the reset at once through the reset synchronizer's output gate and is released
# only through its two flops, so no path from the port is timed.
set_false_path -from [get_ports i_rst_n]
