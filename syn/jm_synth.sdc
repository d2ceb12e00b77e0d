# =============================================================================
# jm_synth.sdc : constraints before placement
# =============================================================================

source [file join [file dirname [info script]] jm_top.sdc]

# The reset net is buffered only during placement, so before it no path
# from rst_n and no asynchronous reset pin is timed. Layout times them all
# with jm_top.sdc: recovery and removal at the reset pins and the paths
# from rst_n through the ready outputs.
set_false_path -from [get_ports rst_n]
set_false_path -to [get_pins -hierarchical {*/RN */RESETN}]
