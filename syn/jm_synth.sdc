# =============================================================================
# jm_synth.sdc : constraints before placement
# =============================================================================

source [file join [file dirname [info script]] jm_top.sdc]

# The reset net is buffered only during placement, so before it the
# asynchronous reset pins are not timed. Layout times them with jm_top.sdc.
set_false_path -to [get_pins -hierarchical {*/RN */RESETN}]
