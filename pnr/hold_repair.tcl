# ============================================================================
# hold_repair.tcl : second hold repair after the clock tree
# ============================================================================

# The block's clock carries 50 ps of uncertainty on hold as well, and units
# that copy wide tables from register to register have thousands of paths of
# one gate. The flow's repair stops at buffers for a fifth of the instances,
# so it is run again with a higher cap, aiming 10 ps above zero to leave room
# for the change from placement to routed parasitics.
repair_timing -hold -hold_margin 10 -max_buffer_percent 60 -verbose

detailed_placement
check_placement -verbose
