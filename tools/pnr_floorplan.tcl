# ============================================================================
# pnr_floorplan.tcl : router hook after the floorplan
# ============================================================================

# Port delays of a unit are given on a virtual clock. It takes the tree's
# arrival at the registers as its latency from here to the final report.
align_virtual_clocks -follow
