# =============================================================================
# jm_port_clock.tcl : port delays counted from the unit's clock tree
# =============================================================================

# The port delays of jm_top.sdc count from clk_ports, which stands for the
# registers outside the unit and is ideal before the tree. In the block the
# top-level tree balances the units' trees, so those registers see the clock
# about as late as the unit's own. Once the tree is built, the port delays
# are therefore counted from the clock at one register clock pin of the
# unit, the one whose arrival lies nearest the mean arrival of all its
# registers at both corners. The pin is chosen by its arrival alone, never
# for slack, and its arrival follows the tree through every later step.
#
# A virtual clock's source latency takes one early and one late value for
# all corners, and the timer uses the early value for hold at inputs and
# setup at outputs. At BC that would either pass inputs that miss hold or
# fail outputs for hold by the difference between the two corners' trees.
# A reference pin is timed at each corner with that corner's tree.

# Port delays of jm_top.sdc, from the same budget table. The flow's steps
# drop SDC_FILE, so the files are found beside this one.
set ::jm_syn_dir [file dirname [file normalize [info script]]]
source [file join $::jm_syn_dir jm_ports.tcl]

# Mean arrival of clk at the unit's register clock pins, early at BC and
# late at WC, and the pin nearest both
proc jm_port_clock_pin {} {
  set pins {}
  set early_sum 0.0
  set late_sum  0.0
  foreach pin [all_registers -clock clk -edge_triggered -clock_pins] {
    set early [get_property $pin arrival_min_rise]
    set late  [get_property $pin arrival_max_rise]
    if {![string is double -strict $early] || ![string is double -strict $late]
        || abs($late) > 1e6} {
      continue
    }
    lappend pins [list $pin $early $late]
    set early_sum [expr {$early_sum + $early}]
    set late_sum  [expr {$late_sum + $late}]
  }
  if {[llength $pins] == 0} {
    error "port clock: no register clock pin of clk has an arrival"
  }
  set early_mean [expr {$early_sum / [llength $pins]}]
  set late_mean  [expr {$late_sum / [llength $pins]}]

  set best ""
  foreach entry $pins {
    lassign $entry pin early late
    set distance [expr {abs($early - $early_mean) + abs($late - $late_mean)}]
    if {$best eq "" || $distance < $best_distance} {
      set best          $entry
      set best_distance $distance
    }
  }
  lassign $best pin early late
  puts [format "port clock: mean arrival %.1f ps at BC and %.1f ps at WC over %d register clock pins" \
          $early_mean $late_mean [llength $pins]]
  puts [format "port clock: reference pin %s at %.1f ps (BC) and %.1f ps (WC)" \
          [get_full_name $pin] $early $late]
  return $pin
}

proc jm_port_clock {} {
  set pin     [jm_port_clock_pin]
  set period  [get_property [get_clocks clk] period]
  set groups  [jm_port_delays [file join $::jm_syn_dir port_budgets.txt] [jm_design_name] $period]

  unset_input_delay  -clock clk_ports [all_inputs -no_clocks]
  unset_output_delay -clock clk_ports [all_outputs]
  foreach group $groups {
    lassign $group direction max min ports
    if {$direction eq "input"} {
      set_input_delay  -clock clk -reference_pin $pin -max $max $ports
      set_input_delay  -clock clk -reference_pin $pin -min $min $ports
    } else {
      set_output_delay -clock clk -reference_pin $pin -max $max $ports
      set_output_delay -clock clk -reference_pin $pin -min $min $ports
    }
  }
}

# The flow repairs timing right after the tree, with no hook in between, so
# its repair step counts the ports from the tree first. Later steps read the
# constraints that this step writes.
if {[info commands ::jm_flow_repair_timing] eq ""} {
  rename ::repair_timing_helper ::jm_flow_repair_timing
  proc ::repair_timing_helper {args} {
    jm_port_clock
    jm_flow_repair_timing {*}$args
  }
}
