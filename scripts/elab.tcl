# Elaboration checks of one build, run from the repository root
proc env_or {name default} {
  if {[info exists ::env($name)]} {
    return $::env($name)
  }
  return $default
}

proc read_flat {file_list top params} {
  yosys design -reset
  yosys read_slang -f $file_list --top $top {*}$params
  yosys hierarchy -check -top $top
  yosys proc
  yosys flatten
  yosys opt_clean
}

# Undriven variable bits come out of read_slang as x constants, not as undriven wires. We drop
# the x inputs of multiplexers first, because dynamic index writes leave those behind, and then
# look for x bits in every other connection outside the memory cells.
proc x_connections {} {
  yosys opt_expr -mux_undef
  yosys opt_clean
  set channel [file tempfile rtlil_name .il]
  close $channel
  yosys write_rtlil $rtlil_name
  set handle [open $rtlil_name]
  set lines [split [read $handle] "\n"]
  close $handle
  file delete $rtlil_name

  set found {}
  set module ""
  set cell_type ""
  set cell_name ""
  foreach line $lines {
    if {[regexp {^module (\S+)} $line -> name]} {
      set module $name
    } elseif {[regexp {^  cell (\S+) (\S+)} $line -> type name]} {
      set cell_type $type
      set cell_name $name
    } elseif {[regexp {^  end} $line]} {
      set cell_type ""
      set cell_name ""
    } elseif {[regexp {^\s+connect (.*)$} $line -> body] && ![string match {$mem*} $cell_type]} {
      if {[regexp {[0-9]+'[01xz]*x} $body]} {
        lappend found "$module $cell_type $cell_name: $body"
      }
    }
  }
  return $found
}

set block_list [env_or ELAB_BLOCK_F rtl/pl_lbist.f]
set cells_list [env_or ELAB_CELLS_F rtl/pl_lbist_cells.f]
set block_top [env_or ELAB_TOP pl_lbist_top]
set build_params [list \
  -G HOLD_LATCH_EN=[env_or HOLD_LATCH_EN 1] \
  -G DECOMP_EN=[env_or DECOMP_EN 1] \
  -G MASK_EN=[env_or MASK_EN 1] \
  -G SE_PIPE_STAGES=[env_or SE_PIPE_STAGES 2] \
  -G HU_PIPE_STAGES=[env_or HU_PIPE_STAGES 2]]

# Whole block: no latch, loop, undriven or multiply driven net
exec slang -q -f $block_list --top $block_top {*}$build_params \
  -Wunassigned-variable -Werror=unassigned-variable 2>@1
read_flat $block_list $block_top $build_params
yosys check -assert -noinit -nolatches
set undriven [x_connections]
if {[llength $undriven] > 0} {
  error "undriven or x bits in $block_top:\n[join $undriven "\n"]"
}
yosys log "block $block_top $build_params: no latch, loop or driver problem"

# Cells: exactly the intended latches
foreach {top params latches} {
  pl_lbist_scan_cell {-G HOLD_LATCH_EN=1} 1
  pl_lbist_scan_cell {-G HOLD_LATCH_EN=0} 0
  pl_lbist_clk_gate {} 1
} {
  read_flat $cells_list $top $params
  yosys select -assert-count $latches t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$_DLATCH*
  yosys check -assert -noinit
  yosys log "cell $top $params: $latches latch"
}
