# =============================================================================
# jm_macro_snap.tcl : macro pin columns between M5 tracks
# =============================================================================

# The register file macros have their M4 signal pins in one column, 0.024 um
# wide, with the macro's own M4 supply straps 0.024 um inside it and its M4
# obstruction 0.076 um inside it. M5 is open above the macro. Left alone, the
# router drops vias onto the pins or into that gap, and their M4 enclosures
# break the spacing to the straps, the obstruction and the next pin. So each
# macro is moved by at most half a track in x, which puts the pin column
# midway between two M5 tracks, and jm_macro_block.tcl blocks V4 over the
# macro. A pin is then reached by an M4 stub from a via outside the macro.

source [file join [file dirname [info script]] jm_macro_pins.tcl]

set block       [ord::get_db_block]
set tech        [ord::get_db_tech]
set pin_layer   [$tech findLayer M4]
set track_layer [$tech findLayer M5]
set grid        [$block findTrackGrid $track_layer]
set track_start [lindex [$grid getGridPatternX 0] 0]
set track_pitch [lindex [$grid getGridPatternX 0] 2]
set moved       0

foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }

  # Column of the M4 signal pins
  set bounds [jm_macro_pin_box $inst $pin_layer]
  if {$bounds eq ""} {
    continue
  }
  set column [list [$bounds xMin] [$bounds xMax]]

  # Column centre midway between tracks
  set centre [expr {([lindex $column 0] + [lindex $column 1]) / 2}]
  set offset [expr {($centre - $track_start - $track_pitch / 2) % $track_pitch}]
  if {$offset > $track_pitch / 2} {
    set shift [expr {$track_pitch - $offset}]
  } else {
    set shift [expr {-$offset}]
  }
  if {$shift != 0} {
    set status [$inst getPlacementStatus]
    $inst setPlacementStatus PLACED
    lassign [$inst getLocation] x y
    $inst setLocation [expr {$x + $shift}] $y
    $inst setPlacementStatus $status
    incr moved
  }
}

puts "macro access: $moved macros moved onto the M5 track midpoints"
