# =============================================================================
# synth.tcl : gatesyn synthesis and slow-corner timing
# =============================================================================

proc setting {name {default ""}} {
  if {[info exists ::env($name)] && $::env($name) ne ""} {
    return $::env($name)
  }
  return $default
}

set top     [setting SYNTH_TOP]
set out     [setting SYNTH_OUT]
set keep    [setting SYNTH_KEEP]
file mkdir $out

# -----------------------------------------------------------------------------
# Libraries and sources
# -----------------------------------------------------------------------------

# Standard cells first, since the first library sets the time unit
read_liberty -dont_use [setting SYNTH_DONT_USE] [setting SYNTH_LIBS]
read_liberty [setting SYNTH_MACRO_LIBS]

# Units that are synthesized on their own stay instances of the top
foreach box [setting SYNTH_BLACKBOXES] {
  read_rtl -blackbox $box
}

# Top parameters as NAME=VALUE words, such as a reduced configuration
set parameters {}
foreach word [setting SYNTH_PARAMETERS] {
  lappend parameters -parameter $word
}

read_rtl -top $top -ignore_assertions {*}$parameters [setting SYNTH_FILES]
if {$keep ne ""} {
  set_keep_hierarchy $keep
}

set_tie_cells -high {TIEHIx1_ASAP7_75t_R H} -low {TIELOx1_ASAP7_75t_R L}
set_port_buffer BUFx2_ASAP7_75t_R
set_design_rules -same_polarity
set_thread_count [setting SYNTH_THREADS 4]

read_sdc -read_dir [file dirname [setting SYNTH_SDC]] [setting SYNTH_SDC]

# -----------------------------------------------------------------------------
# Build
# -----------------------------------------------------------------------------

# The stages folder lets eqcheck prove the netlist against the RTL
file delete -force $out/stages
synthesize -stages $out/stages
write_netlist $out/$top.v
write_reference -findings $out/$top.ref.found $out/$top.ref.v

# -----------------------------------------------------------------------------
# Reports
# -----------------------------------------------------------------------------

proc section {title} {
  puts "\n==== $title"
}

section results
report_results
section estimate
report_estimate -path_count 4
section cells
report_cell_usage
section memories
report_memories
section endpoints
report_checks -path_count 40 -format end

# Worst path of each group
set registers [all_registers]
foreach {group from to} [list \
    in2reg  [all_inputs] $registers \
    reg2reg $registers   $registers \
    reg2out $registers   [all_outputs] \
    in2out  [all_inputs] [all_outputs]] {
  section "group $group"
  if {[catch {report_checks -path_count 3 -from $from -to $to} message]} {
    puts "not timed: $message"
  }
}
