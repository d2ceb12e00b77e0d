# =============================================================================
# jm_hold_repair.tcl : second hold repair with a higher buffer limit
# =============================================================================

# Thousands of inputs reach a register or a RAM write pin through one or two
# cells, and each needs up to 400 ps of hold delay behind a clock tree of
# 150 to 550 ps. The flow's repair stops at its buffer limit of 20 % of the
# instances with such endpoints left, although their setup slack is wide.
# Repair runs again after the flow's own, with a limit of 50 %, and the
# cells are legalized before global routing.
set hold_buffer_percent 50

repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) \
  -max_buffer_percent $hold_buffer_percent -verbose
detailed_placement
check_placement -verbose
