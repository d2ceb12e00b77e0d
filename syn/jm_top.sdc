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

# Logic outside the block takes 30 % of the cycle on each side. Its minimum
# delay keeps hold checks on the input registers, and the negative output
# minimum stands for a 20 ps hold time of the register outside. Layout reads
# the four delays by these names.
set input_delay_max    625
set input_delay_min    50
set output_delay_max   625
set output_delay_min   -20
set driving_cell       BUFx2_ASAP7_75t_R
set output_load        2.0

set data_inputs [all_inputs -no_clocks]

set_input_delay  -clock clk_ports -max $input_delay_max  $data_inputs
set_input_delay  -clock clk_ports -min $input_delay_min  $data_inputs
set_output_delay -clock clk_ports -max $output_delay_max [all_outputs]
set_output_delay -clock clk_ports -min $output_delay_min [all_outputs]
set_driving_cell -lib_cell $driving_cell $data_inputs
set_load $output_load [all_outputs]

# -----------------------------------------------------------------------------
# Reset
# -----------------------------------------------------------------------------

# rst_n is asynchronous and enters only the reset synchronizer. The
# synchronized reset leaves a register and is timed as a register path.
set_false_path -from [get_ports rst_n]
