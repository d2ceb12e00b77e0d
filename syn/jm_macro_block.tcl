# =============================================================================
# jm_macro_block.tcl : V4 blockage over the register file macros
# =============================================================================

# Vias inside the pin edge of a macro would land in the gap between its pins
# and its M4 obstruction (see jm_macro_snap.tcl). V4 is blocked over every
# macro from one cut spacing inside its pin edge. This runs before global
# routing, because the power grid is cut back where the blockage lies.

source [file join [file dirname [info script]] jm_macro_pins.tcl]

set block     [ord::get_db_block]
set tech      [ord::get_db_tech]
set pin_layer [$tech findLayer M4]
set cut_layer [$tech findLayer V4]
set cut_space [expr {round(0.034 * [$tech getDbUnitsPerMicron])}]
set blocked   0

foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }

  # Side of the M4 signal pins
  set bounds [jm_macro_pin_box $inst $pin_layer]
  if {$bounds eq ""} {
    continue
  }
  set column [$bounds xMin]

  set box [$inst getBBox]
  if {$column == [$box xMin]} {
    set left  [expr {[$box xMin] + $cut_space}]
    set right [$box xMax]
  } else {
    set left  [$box xMin]
    set right [expr {[$box xMax] - $cut_space}]
  }
  odb::dbObstruction_create $block $cut_layer $left [$box yMin] $right [$box yMax]
  incr blocked
}

puts "macro access: V4 blocked over $blocked macros"
