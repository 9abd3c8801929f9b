# Elaboration checks of one build of the reference ring, run from the repository root
proc env_or {name default} {
  if {[info exists ::env($name)]} {
    return $::env($name)
  }
  return $default
}

set file_list psn/rtl/psn.f
set ring_params [list -G W=[env_or PSN_W 16] -G REPAIR_EN=[env_or PSN_REPAIR_EN 1]]

proc elaborate {file_list top params} {
  yosys design -reset
  yosys read_slang -f $file_list --top $top {*}$params
  yosys hierarchy -check -top $top
  yosys proc
}

# Latch cells that do not come from the clock gate wrapper. read_slang flattens the design, so
# the wrapper's latch is known by its source attribute.
proc latches_outside_gate {} {
  return [list t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$_DLATCH* t:\$_DLATCHSR* %u %u %u %u \
    a:src=*pl_lbist_clk_gate.sv* %d]
}

proc all_latches {} {
  return [list t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$_DLATCH* t:\$_DLATCHSR* %u %u %u %u]
}

# read_slang turns a variable bit that nothing assigns into an x constant rather than an
# undriven wire. The x inputs that dynamic index writes leave on multiplexers are dropped first,
# and any x left on a connection outside a memory cell is an undriven bit.
proc undriven_bits {} {
  yosys opt_expr -mux_undef
  yosys opt_clean
  set channel [file tempfile rtlil_path .il]
  close $channel
  yosys write_rtlil $rtlil_path
  set handle [open $rtlil_path]
  set text [read $handle]
  close $handle
  file delete $rtlil_path

  set found {}
  set module ""
  set cell ""
  foreach line [split $text "\n"] {
    if {[regexp {^module (\S+)} $line -> name]} {
      set module $name
    } elseif {[regexp {^  cell (\S+) (\S+)} $line -> type name]} {
      set cell "$type $name"
    } elseif {[regexp {^  end} $line]} {
      set cell ""
    } elseif {[regexp {^\s+connect (.*)$} $line -> body]} {
      if {![string match {$mem*} $cell] && [regexp {[0-9]+'[01xz]*x} $body]} {
        lappend found "$module $cell: $body"
      }
    }
  }
  return $found
}

# Every variable assigned, checked by slang on the source
exec slang -q -f $file_list --top psn_ring {*}$ring_params \
  -Wunassigned-variable -Werror=unassigned-variable 2>@1

# A ring build: no latch, loop, undriven or multiply driven net
proc check_ring {file_list params} {
  elaborate $file_list psn_ring $params
  yosys select -assert-none {*}[latches_outside_gate]
  yosys flatten
  yosys opt_clean
  yosys check -assert -noinit
  set undriven [undriven_bits]
  if {[llength $undriven] > 0} {
    error "undriven bits in psn_ring $params:\n[join $undriven "\n"]"
  }
  yosys log "psn_ring $params: no latch, loop or driver problem"
}

# Reference ring, and a ring of 63 nodes
check_ring $file_list $ring_params
check_ring $file_list [concat $ring_params -G EXTRA_NODES=57]

# Test clock cell: the latches of its two clock gates and nothing else
elaborate $file_list psn_test_clock_cell {}
yosys select -assert-none {*}[latches_outside_gate]
yosys flatten
yosys select -assert-count 2 {*}[all_latches]
yosys check -assert -noinit
set undriven [undriven_bits]
if {[llength $undriven] > 0} {
  error "undriven bits in psn_test_clock_cell:\n[join $undriven "\n"]"
}
yosys log "psn_test_clock_cell: two latches, no loop or driver problem"
