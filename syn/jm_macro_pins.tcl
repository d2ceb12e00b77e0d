# =============================================================================
# jm_macro_pins.tcl : signal pin of a macro on a layer
# =============================================================================

# Box of the first signal pin of inst with a shape on layer, or an empty
# string. The register file macros have all their M4 signal pins in one
# column, so this box gives the column.
proc jm_macro_pin_box {inst layer} {
  foreach iterm [$inst getITerms] {
    if {[[$iterm getMTerm] getSigType] ne "SIGNAL"} {
      continue
    }
    foreach pin [[$iterm getMTerm] getMPins] {
      foreach box [$pin getGeometry] {
        if {[$box getTechLayer] eq $layer} {
          return [$iterm getBBox]
        }
      }
    }
  }
  return ""
}
