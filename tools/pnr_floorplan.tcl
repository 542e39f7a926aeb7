# ============================================================================
# pnr_floorplan.tcl : router hook after the floorplan
# ============================================================================

# Port delays between a port and a register are given on the virtual clock
# clk_ports. It takes the tree's arrival at the registers as its latency from
# here to the final report. The virtual clock of paths from an input straight
# to an output (clk_through) keeps no latency, so it is not named here. The
# stock flow has no variable for this step. The router's own
# (PNR_ALIGN_VIRTUAL_CLOCKS=1 on the flow's command line) left the port clock
# at zero latency when the clock tree was built.
align_virtual_clocks -follow clk_ports
