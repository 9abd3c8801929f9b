# Sign-off figures of make synth and make pnr, run in the flow's openroad with SIGNOFF_STAGE set
#
# Every figure is taken from the design database, the timer or the flow's own metrics. Anything
# that cannot be found or read stops the script without its closing verdict line, and the make
# rule treats a missing verdict as a failure.

package require json

source $::env(SCRIPTS_DIR)/load.tcl

set stage $::env(SIGNOFF_STAGE)
set reports $::env(REPORTS_DIR)
set summary_path $reports/signoff_$stage.rpt
set summary [open $summary_path w]
set failures {}

proc figure {text} {
  global summary
  puts $summary $text
  puts $text
}

proc fail {text} {
  global failures
  lappend failures $text
  figure "FAIL $text"
}

proc picoseconds {seconds} {
  return [format "%.1f" [expr {$seconds * 1e12}]]
}

# Design and parasitics
if {$stage eq "synth"} {
  load_design 1_synth.odb 1_synth.sdc
  set corners WC
} elseif {$stage eq "layout"} {
  load_design 6_final.odb 6_final.sdc
  set spef $::env(RESULTS_DIR)/6_final.spef
  if {![file exists $spef]} {
    error "no extracted parasitics in $spef"
  }
  set_propagated_clock [all_clocks]
  read_spef $spef
  set corners $::env(CORNERS)
} else {
  error "SIGNOFF_STAGE must be synth or layout, not $stage"
}
figure "stage $stage"

# Constraint coverage
# check_setup prints only problems: unclocked registers, ports without delays, loops and so on.
set check_path $reports/signoff_${stage}_check_setup.rpt
check_setup -verbose > $check_path
set handle [open $check_path]
set problems [string trim [read $handle]]
close $handle
if {$problems ne ""} {
  fail "check_setup reports constraint problems, see [file tail $check_path]"
}

# Worst slack per corner
# Before placement resets are not buffered yet, so only setup at the slow corner counts there.
foreach corner $corners {
  foreach type {max min} {
    set slack [sta::worst_slack_scene $corner $type]
    set name [expr {$type eq "max" ? "setup" : "hold"}]
    figure "slack $corner $name [picoseconds $slack] ps"
    if {$slack < 0 && ($stage eq "layout" || $type eq "max")} {
      fail "negative $name slack at $corner"
    }
  }
}

# Size and worst setup slack per unit
# The first element of an instance name is the unit, and output ports form a group of their own.
set block [ord::get_db_block]
set microns [[ord::get_db_tech] getDbUnitsPerMicron]
array set unit_cells {}
array set unit_area {}
array set unit_slack {}
proc unit_of {name} {
  set unit top
  regexp {^([^/.]+)[/.]} $name -> unit
  return $unit
}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master getType] ne "CORE"} {
    continue
  }
  set unit [unit_of [$inst getName]]
  if {![info exists unit_cells($unit)]} {
    set unit_cells($unit) 0
    set unit_area($unit) 0.0
  }
  incr unit_cells($unit)
  set unit_area($unit) [expr {$unit_area($unit)
    + double([$master getWidth]) * [$master getHeight] / ($microns * $microns)}]
}
foreach pin [all_registers -data_pins] {
  set unit [unit_of [get_full_name $pin]]
  set slack [get_property $pin slack_max]
  if {![info exists unit_slack($unit)] || $slack < $unit_slack($unit)} {
    set unit_slack($unit) $slack
  }
}
foreach port [all_outputs] {
  set slack [get_property $port slack_max]
  if {![info exists unit_slack(ports)] || $slack < $unit_slack(ports)} {
    set unit_slack(ports) $slack
  }
}
set total_cells 0
set total_area 0.0
foreach unit [lsort [array names unit_cells]] {
  set slack [expr {[info exists unit_slack($unit)] ? [format "%.1f" $unit_slack($unit)] : "-"}]
  figure [format "unit %s cells %d area %.1f um2 setup %s ps" $unit $unit_cells($unit) \
    $unit_area($unit) $slack]
  incr total_cells $unit_cells($unit)
  set total_area [expr {$total_area + $unit_area($unit)}]
}
figure [format "ports setup %.1f ps" $unit_slack(ports)]
figure [format "cells %d area %.1f um2" $total_cells $total_area]
if {$stage eq "layout"} {
  set core [$block getCoreArea]
  set core_area [expr {double([$core dx]) * [$core dy] / ($microns * $microns)}]
  figure [format "core %.1f um2 utilization %.1f%%" $core_area [expr {100.0 * $total_area / $core_area}]]
}

# Routing
# The router's violation count comes from its own metrics. An open net shows as a driver whose
# extracted parasitic network misses one of its loads, or has none at all.
if {$stage eq "layout"} {
  set metrics_path $::env(LOG_DIR)/5_2_route.json
  set handle [open $metrics_path]
  set metrics [json::json2dict [read $handle]]
  close $handle
  set violations [dict get $metrics detailedroute__route__drc_errors]
  figure "router violations $violations"
  if {$violations != 0} {
    fail "router DRC violations"
  }

  with_output_to_variable annotation {
    report_parasitic_annotation -report_unannotated
  }
  set section ""
  set unannotated 0
  set partial 0
  foreach line [split $annotation "\n"] {
    if {[regexp {^Found \d+ unannotated drivers} $line]} {
      set section unannotated
    } elseif {[regexp {^Found \d+ partially unannotated drivers} $line]} {
      set section partial
    } elseif {[regexp {^ (\S+)$} $line -> name] && $section ne ""} {
      # A driver without loads (an unused output or a dummy clock load) has nothing to route.
      set term "NULL"
      foreach candidate [list $name [string map {"\\" ""} $name]] {
        if {$term eq "NULL"} {
          set term [$block findITerm $candidate]
        }
        if {$term eq "NULL"} {
          set term [$block findBTerm $candidate]
        }
      }
      if {$term eq "NULL"} {
        error "no pin or port named $name"
      }
      set net [$term getNet]
      if {$section eq "unannotated" && ($net eq "NULL"
          || [llength [$net getITerms]] + [llength [$net getBTerms]] < 2)} {
        continue
      }
      incr $section
    } elseif {[regexp {^  \S+$} $line] && $section eq "partial"} {
      # the loads that a partly routed driver misses
    } elseif {[string trim $line] ne ""} {
      error "cannot read the parasitic annotation report line '$line'"
    }
  }
  if {$section ne "partial"} {
    error "the parasitic annotation report is incomplete"
  }
  figure "open nets $partial partly routed, $unannotated without wires"
  if {$partial != 0 || $unannotated != 0 || ![design_is_routed]} {
    fail "unrouted or open nets"
  }
}

if {[llength $failures] == 0} {
  figure "signoff $stage passed"
} else {
  figure "signoff $stage FAILED: [join $failures {, }]"
}
close $summary
