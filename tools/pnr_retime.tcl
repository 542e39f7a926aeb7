# ============================================================================
# pnr_retime.tcl : routed unit timed again under the present constraints
# ============================================================================

# The router's own corners, libraries and parasitics, with the constraints
# read anew, so that a layout can be checked against a changed budget
# without being laid out again. Figures go out in the form of signoff.txt.

define_corners WC BC
foreach lib $::env(RETIME_WC_LIBS) {
  read_liberty -corner WC $lib
}
foreach lib $::env(RETIME_BC_LIBS) {
  read_liberty -corner BC $lib
}
read_db $::env(RETIME_DB)
read_spef $::env(RETIME_SPEF)

read_sdc $::env(RETIME_SDC)
set_propagated_clock [get_clocks clk]
align_virtual_clocks -follow clk_ports

# ----------------------------------------------------------------------------
# Worst setup and hold slack per corner, ps
# ----------------------------------------------------------------------------

set handle [open $::env(RETIME_OUT) w]
foreach corner {WC BC} {
  set scene [sta::find_scene $corner]
  foreach {check min_max} {setup max hold min} {
    set slack [sta::worst_slack_scene $scene $min_max]
    puts $handle [format "%-6s %-3s %10.1f" $check $corner [expr {$slack * 1e12}]]
  }
}
close $handle
