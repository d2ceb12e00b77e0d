# =============================================================================
# wiring.tcl : laypnr wiring check of a routed layout
# =============================================================================

read_db $::env(WIRING_DB)

# Opens, dead ends, rings and joints, by metal alone
set faults [check_wiring]
if {![string is integer -strict $faults]} {
  error "signoff: check_wiring gave no fault count: $faults"
}
puts "signoff: wiring faults $faults"
if {$faults > 0} {
  error "signoff: $faults wiring faults"
}
