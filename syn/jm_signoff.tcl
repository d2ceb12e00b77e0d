# =============================================================================
# jm_signoff.tcl : routed layout checks at both corners
# =============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]

set spef $::env(RESULTS_DIR)/6_final.spef
if {[file exists $spef]} {
  read_spef $spef
} else {
  puts "signoff: no extracted parasitics, global route estimate used"
  estimate_parasitics -global_routing
}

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
