# ============================================================================
# pnr_floorplan.tcl : router hook after the floorplan
# ============================================================================

# Port delays of a unit are given on a virtual clock. It takes the tree's
# arrival at the registers as its latency from here to the final report.
# The stock flow has no variable for this step. The router's own
# (PNR_ALIGN_VIRTUAL_CLOCKS=1 on the flow's command line) left the port clock
# at zero latency when the clock tree was built.
align_virtual_clocks -follow
