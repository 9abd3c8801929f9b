# Routing and timing figures of the finished layout, run through the flow's `make run`

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

# Extracted parasitics
# The final stage writes the SPEF from its own extraction. Without it the slack would come from
# wire estimates, so a missing file stops the script.
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

set reports $::env(REPORTS_DIR)
set handle [open $reports/pnr_checks.rpt w]

# Routed nets
# A net with fewer than two pins has nothing to route. Supply nets belong to the power grid.
set block [ord::get_db_block]
set signal_nets 0
set routed_nets 0
set unrouted {}
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] ne "NULL"} {
    incr routed_nets
  } else {
    lappend unrouted [$net getName]
  }
}
puts $handle "nets $signal_nets routed $routed_nets"
foreach name $unrouted {
  puts $handle "unrouted $name"
}
puts $handle "design_is_routed [design_is_routed]"

# Worst slack per corner
# The scene query answers in seconds, and the reports use picoseconds.
foreach corner $::env(CORNERS) {
  foreach type {max min} {
    set slack [expr {[sta::worst_slack_scene $corner $type] * 1e12}]
    puts $handle [format "slack %s %s %.1f" $corner $type $slack]
  }
}

# Area
# Fill, tap and end cap cells are physical only and stay out of the cell count.
set microns [[ord::get_db_tech] getDbUnitsPerMicron]
set cells 0
set cell_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master getType] ne "CORE"} {
    continue
  }
  incr cells
  set cell_area [expr {$cell_area + double([$master getWidth]) * [$master getHeight]}]
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / ($microns * $microns)}]
set cell_area [expr {$cell_area / ($microns * $microns)}]
puts $handle [format "cells %d area %.1f core %.1f" $cells $cell_area $core_area]
close $handle

report_worst_slack -max -digits 1 >> $reports/pnr_checks.rpt
report_worst_slack -min -digits 1 >> $reports/pnr_checks.rpt
report_tns -max -digits 1 >> $reports/pnr_checks.rpt
report_tns -min -digits 1 >> $reports/pnr_checks.rpt

# Worst paths for the log
foreach corner $::env(CORNERS) {
  report_checks -path_delay max -scenes $corner -group_path_count 3 -format end -digits 1 \
    > $reports/pnr_paths_$corner.rpt
  report_checks -path_delay min -scenes $corner -group_path_count 3 -format end -digits 1 \
    >> $reports/pnr_paths_$corner.rpt
}

# Constraint coverage
check_setup -verbose >> $reports/pnr_checks.rpt
set handle [open $reports/pnr_checks.rpt a]
puts $handle "checks finished"
close $handle
