# =============================================================================
# jm_block_timing.tcl : slow-corner timing of the whole block netlist
# =============================================================================

proc setting {name {default ""}} {
  if {[info exists ::env($name)] && $::env($name) ne ""} {
    return $::env($name)
  }
  if {$default eq ""} {
    error "block timing: $name is not set"
  }
  return $default
}

proc section {title} {
  puts "==== $title [clock format [clock seconds] -format %T -gmt 1]"
}

# Unit of a pin, the first level of its instance path
proc unit_of {pin} {
  if {[get_property $pin is_port]} {
    return port
  }
  set first [lindex [split [get_full_name $pin] /] 0]
  if {[dict exists $::unit_names $first]} {
    return $first
  }
  return top
}

# Logic levels of a path, the launching register not counted
proc path_levels {path_end} {
  set levels [expr {[get_property [get_property $path_end startpoint] is_port] ? 0 : -1}]
  foreach point [get_property $path_end points] {
    set pin [get_property $point pin]
    if {![get_property $pin is_port] && [get_property $pin direction] eq "output"} {
      incr levels
    }
  }
  return $levels
}

# One line a path: units, slack, levels, start and end points. With
# "between" only the paths whose start and end units differ are listed.
proc path_lines {label path_ends {between 0}} {
  foreach path_end $path_ends {
    set start [get_property $path_end startpoint]
    set end [get_property $path_end endpoint]
    set from [unit_of $start]
    set to [unit_of $end]
    if {$between && $from eq $to} {
      continue
    }
    puts [format "%s %s %s %.1f %d %s %s" $label $from $to [get_property $path_end slack] \
            [path_levels $path_end] [get_full_name $start] [get_full_name $end]]
  }
}

# Load pins of the synchronized reset, through the buffers and inverters
# that repeat it
proc reset_load_pins {cells} {
  set loads {}
  set seen [dict create]
  set drivers [get_pins -of_objects [get_cells $cells] -filter "direction == output"]
  while {[llength $drivers] > 0} {
    set next {}
    foreach driver $drivers {
      foreach pin [get_fanout -from $driver -flat -pin_levels 1] {
        set name [get_full_name $pin]
        if {[dict exists $seen $name] || [get_property $pin is_port]
            || [get_property $pin direction] ne "input"} {
          continue
        }
        dict set seen $name 1
        lappend loads $pin
        set cell [get_cells -of_objects $pin]
        if {[regexp {^(BUF|INV|HB)} [get_property $cell ref_name]]} {
          lappend next {*}[get_pins -of_objects $cell -filter "direction == output"]
        }
      }
    }
    set drivers $next
  }
  return $loads
}

# Full report of the worst path from one group of cells to another, for
# the cell patterns of BLOCK_TRACE ("from to"), if it is set
proc trace_path {label} {
  if {![info exists ::env(BLOCK_TRACE)] || $::env(BLOCK_TRACE) eq ""} {
    return
  }
  lassign $::env(BLOCK_TRACE) from to
  section "trace $label"
  set from_cells [get_cells -quiet $from]
  set to_cells [get_cells -quiet $to]
  puts "trace from [llength $from_cells] cells to [llength $to_cells] cells"
  if {[llength $from_cells] > 0 && [llength $to_cells] > 0} {
    report_checks -path_delay max -from $from_cells -to $to_cells -fields {slew cap fanout} \
      -digits 1
  }
}

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------

section read
foreach library [concat [setting BLOCK_LIBS] [setting BLOCK_MACRO_LIBS]] {
  read_liberty $library
}
read_verilog [setting BLOCK_NETLIST]
link_design [setting BLOCK_TOP]
read_sdc [setting BLOCK_SDC]

set units {}
set unit_names {}
foreach cell [get_cells *] {
  if {[get_property $cell is_hierarchical]} {
    lappend units $cell
    dict set unit_names [get_full_name $cell] [get_property $cell ref_name]
  }
}
dict for {name module} $unit_names {
  puts "unit $name $module"
}
puts "reset synchronizer cells [llength [get_cells -quiet [setting BLOCK_RESET_CELLS]]]"
if {[llength $units] == 0 || [llength [get_cells -quiet [setting BLOCK_RESET_CELLS]]] == 0} {
  error "block timing: no unit instance or no reset synchronizer found"
}

# -----------------------------------------------------------------------------
# Reset into logic
# -----------------------------------------------------------------------------

# Data pins reached from the synchronized reset, before the reset exception
section "reset into logic"
path_lines reset [find_timing_paths -from [get_cells [setting BLOCK_RESET_CELLS]] -path_group clk \
                    -group_path_count [setting BLOCK_RESET_PATHS 2000] -endpoint_path_count 1]

trace_path "with the reset slew"

# -----------------------------------------------------------------------------
# Whole block
# -----------------------------------------------------------------------------

read_sdc [setting BLOCK_RESET_SDC]

# The ready of a register slice or FIFO is in_ready_q && rst_n, and the
# timer gives a gate's output the worst slew of its inputs, also through an
# input whose paths are false. The unbuffered reset net would then slow the
# paths through every ready, so its load pins get an ideal transition.
# OpenSTA reads set_ideal_network, set_ideal_net and set_ideal_transition
# and leaves the slew as it is, and only set_assigned_transition sets it.
set reset_loads [reset_load_pins [setting BLOCK_RESET_CELLS]]
puts "reset load pins [llength $reset_loads]"
if {[llength $reset_loads] == 0} {
  error "block timing: no load pin on the synchronized reset"
}
set_assigned_transition 0 $reset_loads

trace_path "with an ideal reset slew"

section "worst endpoints"
report_checks -path_delay max -group_path_count 20 -format end
report_wns
report_tns

section "worst paths"
path_lines worst [find_timing_paths -path_delay max -group_path_count 50 -endpoint_path_count 1]

section "worst path"
report_checks -path_delay max -fields {fanout} -digits 1

section "hold"
report_checks -path_delay min -group_path_count 5 -format end

# -----------------------------------------------------------------------------
# Paths between units
# -----------------------------------------------------------------------------

# The worst path of every endpoint below BLOCK_SLACK_MAX whose start is in
# another unit, the top or a port. One search serves all pairs of units,
# where a query for each pair would retime the block. A path between units
# is hidden at an endpoint behind a worse path from inside the unit.
section "between units"
path_lines between [find_timing_paths -path_delay max -group_path_count 1000000 \
                      -endpoint_path_count 1 -slack_max [setting BLOCK_SLACK_MAX 200]] 1

section done
