# =============================================================================
# jm_hold_repair.tcl : second hold repair after the clock tree
# =============================================================================

# Every input of a unit that reaches a register needs several hold buffers,
# because the registers see the clock long after the input's minimum delay.
# The repair after the clock tree stops at its buffer limit of 20 % of the
# instances, so this pass goes on with the limit of HOLD_BUFFER_PERCENT. It
# keeps setup slack as the first pass does and is then legalized.
repair_timing -hold \
    -hold_margin $::env(HOLD_SLACK_MARGIN) \
    -max_buffer_percent $::env(HOLD_BUFFER_PERCENT) \
    -verbose

detailed_placement
check_placement -verbose
