# =============================================================================
# jm_signoff.tcl : routed layout checks at both corners
# =============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
source [file join [file dirname [info script]] jm_port_clock.tcl]
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]

# Sign-off slacks come from extracted parasitics only
set spef $::env(RESULTS_DIR)/6_final.spef
if {![file exists $spef]} {
  error "signoff: no extracted parasitics ($spef)"
}
read_spef $spef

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
# Timing
# -----------------------------------------------------------------------------

foreach corner $::env(CORNERS) {
  set setup [worst_slack -max -corner $corner]
  set hold  [worst_slack -min -corner $corner]
  puts [format "signoff: corner %s setup %.1f hold %.1f" $corner $setup $hold]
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
  foreach delay {max min} {
    # One path a group: the reset pins are timed apart from the clock's paths
    set paths [find_timing_paths -path_delay $delay -corner $corner -from [get_ports rst_n]]
    if {[llength $paths] == 0} {
      error "signoff: no timed path from rst_n at $corner"
    }
    set worst [get_property [lindex $paths 0] slack]
    foreach path $paths {
      set worst [expr {min($worst, [get_property $path slack])}]
    }
    lappend slacks $worst
  }
  puts [format "signoff: corner %s reset setup %.1f hold %.1f" $corner {*}$slacks]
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
puts "signoff: unrouted nets $unrouted"
