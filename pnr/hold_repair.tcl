# ============================================================================
# hold_repair.tcl : second hold repair after the clock tree
# ============================================================================

# The block's clock carries 50 ps of uncertainty on hold as well, and units
# that copy wide tables from register to register have thousands of paths of
# one gate. The flow's repair stops at buffers for a fifth of the instances,
# so it is run again with a higher cap and the flow's own margin.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 60 \
  -warn_on_max_buffer_count -verbose

detailed_placement
check_placement -verbose
