# =============================================================================
# jm_ports.tcl : port delays of a unit from the budget table
# =============================================================================

# Times in ps, shares in percent of the period

# -----------------------------------------------------------------------------
# Table
# -----------------------------------------------------------------------------

# Rows as {unit pattern share}, in file order. An unparsed row is an error.
proc jm_budget_rows {table} {
  set file [open $table]
  set rows {}
  set number 0
  while {[gets $file line] >= 0} {
    incr number
    set line [string trim [regsub {#.*$} $line ""]]
    if {$line eq ""} {
      continue
    }
    set words [regexp -all -inline {\S+} $line]
    if {[llength $words] != 3 || ![string is double -strict [lindex $words 2]]
        || [lindex $words 2] <= 0 || [lindex $words 2] >= 100} {
      close $file
      error "port budgets: $table line $number is not a row"
    }
    lappend rows $words
  }
  close $file
  return $rows
}

# Share of the first row that matches the unit and the port's bus name
proc jm_port_share {rows design name} {
  set bus [regsub {\[[0-9]+\]$} $name ""]
  foreach row $rows {
    lassign $row unit pattern share
    if {[string match $unit $design] && [string match $pattern $bus]} {
      return $share
    }
  }
  error "port budgets: no row for port $name of $design"
}

# -----------------------------------------------------------------------------
# Delays
# -----------------------------------------------------------------------------

# Groups {direction max min ports} for every data port of the design. The
# share is the part of the period inside the unit, so the delay outside is
# the rest. Every output may change 20 ps after the edge at the earliest,
# and every input is timed for hold against that.
proc jm_port_delays {table design period} {
  set rows [jm_budget_rows $table]
  set groups {}
  foreach {direction ports min} [list \
      input  [all_inputs -no_clocks] 20 \
      output [all_outputs]           -20] {
    set by_share {}
    foreach port $ports {
      dict lappend by_share [jm_port_share $rows $design [get_full_name $port]] $port
    }
    dict for {share members} $by_share {
      set max [expr {$period * (100.0 - $share) / 100.0}]
      lappend groups [list $direction $max $min $members]
    }
  }
  return $groups
}

# Name of the design being constrained, which some timers give as an object
proc jm_design_name {} {
  set design [current_design]
  if {![regexp {^[A-Za-z_][A-Za-z0-9_]*$} $design]} {
    set design [get_name $design]
  }
  return $design
}
