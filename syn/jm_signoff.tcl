# =============================================================================
# jm_signoff.tcl : routed layout checks at both corners
# =============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
source $::env(SCRIPTS_DIR)/deleteRoutingObstructions.tcl
set syn_dir [file dirname [file normalize [info script]]]
source [file join $syn_dir jm_port_clock.tcl]
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]

# Faults found before timing, which would make the slacks meaningless
set faults 0
proc jm_fault {text} {
  incr ::faults
  puts "signoff: FAIL $text"
}

# Output of a report command as text
proc jm_report {args} {
  sta::redirect_string_begin
  set failed [catch {uplevel 1 $args} message]
  set text [sta::redirect_string_end]
  if {$failed} {
    error $message
  }
  return $text
}

# Slack for the summary, in ps. A miss under 0.05 ps is printed as -0.1 so
# that it never reads as 0.0, and a corner without a timed path is an error.
proc jm_slack {value what} {
  if {![string is double -strict $value] || abs($value) >= 1e6} {
    error "signoff: no timed path for $what"
  }
  set text [format %.1f $value]
  if {$value < 0 && $text >= 0} {
    set text -0.1
  }
  return $text
}

# -----------------------------------------------------------------------------
# Parasitics
# -----------------------------------------------------------------------------

# Sign-off slacks come from extracted parasitics only. The flow writes them
# after the design and leaves an older file in place if extraction does not
# run, so the file must be at least as new as the design.
set odb  $::env(RESULTS_DIR)/6_final.odb
set spef $::env(RESULTS_DIR)/6_final.spef
if {![file exists $spef]} {
  error "signoff: no extracted parasitics ($spef)"
}
if {[file mtime $spef] < [file mtime $odb]} {
  error "signoff: $spef is older than $odb"
}
read_spef $spef

# Drivers without parasitics, allowed only on nets with no load
set annotation [jm_report report_parasitic_annotation -report_unannotated]
set section ""
set counted {}
set bare 0
foreach line [split $annotation "\n"] {
  set line [string trim $line]
  if {$line eq ""} {
    continue
  }
  if {[regexp {^Found ([0-9]+) (unannotated|partially unannotated) drivers\.$} $line -> count section]} {
    dict set counted $section $count
    continue
  }
  # Ports are listed by bare name
  set pin [get_pins -quiet $line]
  if {$pin eq ""} {
    set port [get_ports -quiet $line]
    if {$port ne ""} {
      set pin [sta::get_port_pin $port]
    }
  }
  if {$section eq "" || $pin eq ""} {
    jm_fault "unparsed line of the parasitic annotation report: $line"
    continue
  }
  set net   [get_nets -quiet -of_objects $pin]
  set loads 0
  if {$net ne ""} {
    set loads [expr {[llength [get_pins -quiet -of_objects $net -filter "direction==input"]]
                     + [llength [get_ports -quiet -of_objects $net -filter "direction==output"]]}]
  }
  if {$section eq "partially unannotated" || $loads > 0} {
    incr bare
    if {$bare <= 10} {
      puts "signoff: $section driver with loads $line"
    }
  }
}
if {![dict exists $counted unannotated] || ![dict exists $counted "partially unannotated"]} {
  jm_fault "no parasitic annotation counts"
}
puts "signoff: loaded drivers without parasitics $bare"
if {$bare > 0} {
  jm_fault "$bare loaded drivers without parasitics"
}

# Port clock of the routed tree, beside the pin that the ports count from
jm_port_clock_pin
set sdc_file [open $::env(RESULTS_DIR)/6_final.sdc]
set sdc_text [read $sdc_file]
close $sdc_file
if {![regexp {\-reference_pin \[get_pins \{([^\}]*)\}\]} $sdc_text -> reference]} {
  error "signoff: the port delays count from no pin of the tree"
}
set reference [get_pins $reference]
puts [format "signoff: ports count from %s at %.1f ps (BC) and %.1f ps (WC)" \
        [get_full_name $reference] [get_property $reference arrival_min_rise] \
        [get_property $reference arrival_max_rise]]

# -----------------------------------------------------------------------------
# Constraints
# -----------------------------------------------------------------------------

# Specified clock, 480 MHz
set specified_period 2083.3

# Clock of the layout against the period that jm_top.sdc states
set sdc_file [open [file join $syn_dir jm_top.sdc]]
set stated_text [read $sdc_file]
close $sdc_file
if {![regexp -line {^set\s+clock_period\s+([0-9.]+)\s*$} $stated_text -> stated]} {
  error "signoff: no clock period in jm_top.sdc"
}
set clock [get_clocks -quiet clk]
if {$clock eq ""} {
  jm_fault "no clock clk"
} else {
  set period  [get_property $clock period]
  set sources [lmap source [get_property $clock sources] {get_full_name $source}]
  puts [format "signoff: clock clk period %.1f ps from %s, stated %.1f ps, specified at most %.1f ps" \
          $period $sources $stated $specified_period]
  if {abs($period - $stated) > 0.001} {
    jm_fault [format "clock clk has a period of %.1f ps, not %.1f ps" $period $stated]
  }
  if {$period > $specified_period} {
    jm_fault [format "clock clk has a period of %.1f ps, over the specified %.1f ps" $period $specified_period]
  }
  if {$sources ne "clk"} {
    jm_fault "clock clk comes from $sources, not the port clk"
  }
}

# Every data port has a min and a max delay on clk from a pin of the tree.
# write_sdc gives the delays as the timer holds them.
set written $::env(REPORTS_DIR)/6_signoff.sdc
write_sdc $written
set sdc_file [open $written]
set delays {}
while {[gets $sdc_file line] >= 0} {
  if {![regexp {^set_(input|output)_delay } $line -> direction]} {
    continue
  }
  if {![regexp {\[get_ports (\{[^\}]*\}|\S+)\]$} $line -> ports]} {
    close $sdc_file
    error "signoff: unparsed port delay in $written: $line"
  }
  set on_tree [expr {[regexp {\-clock \[get_clocks \{?clk\}?\]} $line]
                     && [string match "*-reference_pin *" $line]}]
  set sides {}
  foreach side {min max} {
    if {[string match "* -$side *" $line]} {
      lappend sides $side
    }
  }
  if {$sides eq ""} {
    set sides {min max}
  }
  foreach port [string trim $ports "{}"] {
    foreach side $sides {
      dict set delays $direction $port $side [expr {$on_tree ? "tree" : "other"}]
    }
  }
}
close $sdc_file
foreach {direction ports} [list input [all_inputs -no_clocks] output [all_outputs]] {
  set missing 0
  foreach port $ports {
    set name [get_full_name $port]
    foreach side {min max} {
      if {![dict exists $delays $direction $name $side]} {
        set problem "no $side delay"
      } elseif {[dict get $delays $direction $name $side] ne "tree"} {
        set problem "a $side delay not on clk from the tree"
      } else {
        continue
      }
      incr missing
      if {$missing <= 10} {
        puts "signoff: $direction $name has $problem"
      }
    }
  }
  puts "signoff: [llength $ports] $direction ports, $missing delays missing or off the tree"
  if {$missing > 0} {
    jm_fault "$missing $direction port delays missing or off the tree"
  }
}

# Unclocked registers, untimed endpoints, loops, clocks that meet at a
# register, and delays missing on a rise or fall edge
set setup_report [jm_report check_setup -verbose]
if {[string trim $setup_report] ne ""} {
  puts $setup_report
}
foreach line [split $setup_report "\n"] {
  if {[string match "Warning:*" $line]} {
    jm_fault "constraints: [string range $line 9 end]"
  }
}

if {$faults > 0} {
  error "signoff: $faults faults in the parasitics or constraints, so no slack is reported"
}

# -----------------------------------------------------------------------------
# Timing
# -----------------------------------------------------------------------------

foreach corner $::env(CORNERS) {
  set setup [jm_slack [worst_slack -max -corner $corner] "setup at $corner"]
  set hold  [jm_slack [worst_slack -min -corner $corner] "hold at $corner"]
  puts "signoff: corner $corner setup $setup hold $hold"
}

foreach corner $::env(CORNERS) {
  puts "signoff: worst setup path at $corner"
  report_checks -path_delay max -corner $corner -format full_clock_expanded
  puts "signoff: worst hold path at $corner"
  report_checks -path_delay min -corner $corner -format full_clock_expanded
}

# Port paths, which count from the reference pin of the tree
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    puts "signoff: worst $check path from an input at $corner"
    report_checks -path_delay $delay -corner $corner -from [all_inputs -no_clocks] \
      -format full_clock_expanded
    puts "signoff: worst $check path to an output at $corner"
    report_checks -path_delay $delay -corner $corner -to [all_outputs] -format full_clock_expanded
  }
}

# Synchronized reset: recovery and removal at the reset pins, and the paths
# from rst_n into logic and through the ready outputs
foreach corner $::env(CORNERS) {
  set slacks {}
  foreach {delay check} {max setup min hold} {
    # One path a group: the reset pins are timed apart from the clock's paths
    set paths [find_timing_paths -path_delay $delay -corner $corner -from [get_ports rst_n]]
    if {[llength $paths] == 0} {
      error "signoff: no timed path from rst_n at $corner"
    }
    set worst [get_property [lindex $paths 0] slack]
    foreach path $paths {
      set worst [expr {min($worst, [get_property $path slack])}]
    }
    lappend slacks [jm_slack $worst "reset $check at $corner"]
  }
  puts "signoff: corner $corner reset setup [lindex $slacks 0] hold [lindex $slacks 1]"
  puts "signoff: worst reset paths at $corner"
  report_checks -path_delay max -corner $corner -from [get_ports rst_n] -format full_clock_expanded
  report_checks -path_delay min -corner $corner -from [get_ports rst_n] -format full_clock_expanded
}

# -----------------------------------------------------------------------------
# Routing
# -----------------------------------------------------------------------------

# A signal net with more than one pin must carry wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
    if {$unrouted <= 10} {
      puts "signoff: unrouted net [$net getName]"
    }
  }
}

# Design rules of the finished layout, fill included. The routing
# blockages are deleted first, as the flow does before it writes the DEF
# and GDS, because the grid's own V4 cuts over the macros lie in the V4
# blockage of jm_macro_block.tcl and would each count as a short.
deleteRoutingObstructions
set drc_report $::env(REPORTS_DIR)/6_signoff_drc.rpt
file delete -force $drc_report
drt::check_drc -output_file $drc_report
if {![file exists $drc_report]} {
  error "signoff: no design rule report ($drc_report)"
}
set drc_file [open $drc_report]
set violations [regexp -all -line {^violation type:} [read $drc_file]]
close $drc_file
puts "signoff: drc violations $violations"

puts "signoff: unrouted nets $unrouted"
if {$unrouted > 0 || $violations > 0} {
  error "signoff: $unrouted unrouted nets and $violations design rule violations"
}
puts "signoff: done"
