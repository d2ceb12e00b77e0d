# =============================================================================
# block_timing.tcl : gatesyn slow-corner timing of the joined block netlist
# =============================================================================

proc setting {name {default ""}} {
  if {[info exists ::env($name)] && $::env($name) ne ""} {
    return $::env($name)
  }
  return $default
}

proc section {title} {
  puts "\n==== $title"
}

# -----------------------------------------------------------------------------
# Libraries, netlist and constraints
# -----------------------------------------------------------------------------

read_liberty -dont_use [setting SYNTH_DONT_USE] [setting SYNTH_LIBS]
read_liberty [setting SYNTH_MACRO_LIBS]

# The joined netlist holds library cells only, so it is timed as written
read_rtl -top [setting TIMING_TOP] [setting TIMING_NETLIST]
link_design -as_written
read_sdc -read_dir [file dirname [setting SYNTH_SDC]] [setting SYNTH_SDC]

# -----------------------------------------------------------------------------
# Whole block
# -----------------------------------------------------------------------------

set macros [get_cells -quiet -filter {is_macro == true} *]

section results
report_results
puts "macros [llength $macros]"

# Paths between registers are left out: the unit runs time those inside a
# unit, and an interface model holds only part of them
set registers [all_registers]
foreach {group from to} [list \
    in2reg  [all_inputs] $registers \
    reg2out $registers   [all_outputs] \
    in2out  [all_inputs] [all_outputs]] {
  section "group $group"
  if {[catch {report_checks -path_count 3 -from $from -to $to} message]} {
    puts "not timed: $message"
  }
}

# -----------------------------------------------------------------------------
# Paths between units
# -----------------------------------------------------------------------------

# Paths into each instance from the registers and macros of the other
# instances, so that a worse path inside the instance hides none. Each query
# retimes the whole design, so there are two an instance: one line for each
# of the worst endpoints, and the worst paths in full. The top's own
# registers, the reset synchronizer, are taken apart, so that paths from the
# synchronized reset hide no path between units. Instance names hold one or
# two levels (u_csr, g_engine[0].u_engine).
proc unit_paths {file starts endpoints paths} {
  set instances {}
  set channel [open $file]
  while {[gets $channel line] >= 0} {
    if {[llength $line] == 2} {
      lassign $line name module
      dict set instances $name $module
      set members($name) {}
    }
  }
  close $channel
  set members(top) {}

  foreach cell $starts {
    set levels [split [get_full_name $cell] .]
    set owner top
    foreach depth {1 2} {
      set prefix [join [lrange $levels 0 [expr {$depth - 1}]] .]
      if {[llength $levels] > $depth && [dict exists $instances $prefix]} {
        set owner $prefix
        break
      }
    }
    lappend members($owner) $cell
  }

  section instances
  dict for {name module} $instances {
    puts "instance $name $module [llength $members($name)]"
  }
  puts "instance top jm_top [llength $members(top)]"

  set owners [dict keys $instances]
  set inside {}
  foreach to $owners {
    lappend inside {*}$members($to)
  }
  foreach {title from to} [list "top" $members(top) $inside] {
    if {[llength $from] == 0} continue
    section "into $title"
    if {[catch {report_checks -path_count $endpoints -from $from -to $to -format end} message]} {
      puts "not timed: $message"
    }
    section "paths into $title"
    if {[catch {report_checks -path_count $paths -from $from -to $to} message]} {
      puts "not timed: $message"
    }
  }

  foreach to $owners {
    if {[llength $members($to)] == 0} continue
    set outside {}
    foreach from $owners {
      if {$from ne $to} {
        lappend outside {*}$members($from)
      }
    }
    section "into $to"
    if {[catch {report_checks -path_count $endpoints -from $outside -to $members($to) -format end} message]} {
      puts "not timed: $message"
    }
    section "paths into $to"
    if {[catch {report_checks -path_count $paths -from $outside -to $members($to)} message]} {
      puts "not timed: $message"
    }
  }
}

if {[setting TIMING_INSTANCES] ne ""} {
  unit_paths [setting TIMING_INSTANCES] [concat $registers $macros] \
    [setting TIMING_ENDPOINTS 200] [setting TIMING_PATHS 4]
}
