# =============================================================================
# jm_top.sdc : clock and port constraints, 480 MHz
# =============================================================================

# Times in ps and loads in fF, the units of the standard cell library

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------

set clock_period       2083
set clock_uncertainty  20

create_clock -name clk -period $clock_period [get_ports clk]

# Registers outside the unit that launch its inputs and capture its outputs.
# The top-level tree balances the units' trees, so these registers see the
# clock about as late as the unit's own. The clock is ideal before the tree,
# and once the tree is built layout counts the port delays from the clock at
# a register of the unit instead (jm_port_clock.tcl), at each corner.
create_clock -name clk_ports -period $clock_period
set_clock_uncertainty $clock_uncertainty [get_clocks {clk clk_ports}]

# -----------------------------------------------------------------------------
# Ports
# -----------------------------------------------------------------------------

# Each port's share of the cycle inside the unit comes from
# port_budgets.txt, and the logic outside takes the rest. The two shares of
# a connection between units add up to at most the period, and a port of
# the block leaves 30 % to the logic outside it. The layout's copy of this
# file lies elsewhere, so it finds syn/ by JM_SYN_DIR.
if {[info exists ::env(JM_SYN_DIR)]} {
  set syn_dir $::env(JM_SYN_DIR)
} else {
  set syn_dir [file dirname [info script]]
}
source [file join $syn_dir jm_ports.tcl]

set design        [jm_design_name]
set driving_cell  BUFx2_ASAP7_75t_R
set output_load   2.0

foreach group [jm_port_delays [file join $syn_dir port_budgets.txt] $design $clock_period] {
  lassign $group direction max min ports
  if {$direction eq "input"} {
    set_input_delay  -clock clk_ports -max $max $ports
    set_input_delay  -clock clk_ports -min $min $ports
  } else {
    set_output_delay -clock clk_ports -max $max $ports
    set_output_delay -clock clk_ports -min $min $ports
  }
}
set_driving_cell -lib_cell $driving_cell [all_inputs -no_clocks]
set_load $output_load [all_outputs]

# -----------------------------------------------------------------------------
# Reset
# -----------------------------------------------------------------------------

# The block's rst_n is asynchronous and enters only the reset synchronizer.
# A unit's rst_n is the synchronized reset, which leaves a register in the
# top level, and is timed like any port between units: recovery and removal
# at the reset pins and the paths through the ready outputs.
if {$design eq "jm_top"} {
  set_false_path -from [get_ports rst_n]
}
