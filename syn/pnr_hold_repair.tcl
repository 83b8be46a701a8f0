# =============================================================================
# pnr_hold_repair.tcl : hold repair without the buffer cap
# =============================================================================

# Sourced after the flow's repair behind the clock tree. The port delays are
# given against a virtual clock that follows the tree, with its earliest
# arrival from the fast corner and its latest from the slow one, so every
# short path at a port of a wide unit needs hold buffers. The flow's repair
# stops at a fifth more cells, so this pass lifts the cap and runs again on
# the same margin, then legalizes.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) \
  -max_buffer_percent 100 -verbose
detailed_placement
check_placement -verbose
