# =============================================================================
# cts_hold.tcl : hold repair after the clock tree, without a buffer cap
# =============================================================================

# The flow's repair stops at a buffer count of a fifth of the design, which
# the wide shift registers of the delay memory need more than, so hold is
# repaired again here with the same margin and no such cap.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 100 \
  -match_cell_footprint -verbose
detailed_placement
check_placement -verbose
