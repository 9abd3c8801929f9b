# Post-synthesis timing and size per unit of pl_lbist_top, run through the flow's `make run`

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

set reports $::env(REPORTS_DIR)

# Wires carry no parasitics before placement, so every delay below is cell delay into pin load.

# Worst slack and total negative slack over both corners
report_worst_slack -max -digits 1 > $reports/syn_slack.rpt
report_worst_slack -min -digits 1 >> $reports/syn_slack.rpt
report_tns -digits 1 >> $reports/syn_slack.rpt

# Every endpoint at the slow corner
report_checks -path_delay max -corner WC -group_path_count 1000000 -endpoint_path_count 1 \
  -sort_by_slack -format end -digits 1 > $reports/syn_endpoints.rpt

# Worst paths at the slow corner, one per endpoint
report_checks -path_delay max -corner WC -group_path_count 10 -endpoint_path_count 1 \
  -sort_by_slack -digits 1 > $reports/syn_paths.rpt

# Constraint coverage
# check_setup prints only problems, so a closing line tells an empty report from one that was
# never finished.
check_setup -verbose > $reports/syn_check.rpt
set handle [open $reports/syn_check.rpt a]
puts $handle "check_setup finished"
close $handle

# Size per unit
# Instance names keep the hierarchy, so the first path element names the unit. Cells that sit at
# the top level count as top.
set block [ord::get_db_block]
set microns [[ord::get_db_tech] getDbUnitsPerMicron]
array set unit_cells {}
array set unit_area {}
foreach inst [$block getInsts] {
  set unit top
  regexp {^([^/.]+)[/.]} [$inst getName] -> unit
  set master [$inst getMaster]
  set area [expr {double([$master getWidth]) * [$master getHeight] / ($microns * $microns)}]
  if {![info exists unit_cells($unit)]} {
    set unit_cells($unit) 0
    set unit_area($unit) 0.0
  }
  incr unit_cells($unit)
  set unit_area($unit) [expr {$unit_area($unit) + $area}]
}
set handle [open $reports/syn_units.rpt w]
puts $handle "unit cells area_um2"
foreach unit [lsort [array names unit_cells]] {
  puts $handle [format "%s %d %.3f" $unit $unit_cells($unit) $unit_area($unit)]
}
close $handle
