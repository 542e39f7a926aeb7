# ============================================================================
# signoff.tcl : per-corner slack and open nets of the routed unit
# ============================================================================

set signoff_file $::env(REPORTS_DIR)/signoff.txt
set handle [open $signoff_file w]

# ----------------------------------------------------------------------------
# Worst setup and hold slack per corner, ps
# ----------------------------------------------------------------------------

# The library time unit is ps, while the timer answers in seconds
foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  foreach {check min_max} {setup max hold min} {
    set slack [sta::worst_slack_scene $scene $min_max]
    puts $handle [format "%-6s %-3s %10.1f" $check $corner [expr {$slack * 1e12}]]
  }
}

# ----------------------------------------------------------------------------
# Signal nets with two or more pins and no wire
# ----------------------------------------------------------------------------

set block [ord::get_db_block]
set open_nets 0
set signal_nets 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr open_nets
  }
}
puts $handle [format "%-6s %-3s %10d" nets all $signal_nets]
puts $handle [format "%-6s %-3s %10d" open all $open_nets]

close $handle
puts "signoff figures in $signoff_file"

# ----------------------------------------------------------------------------
# Worst endpoints per corner
# ----------------------------------------------------------------------------

set paths_file $::env(REPORTS_DIR)/signoff_paths.rpt
close [open $paths_file w]
foreach corner $::env(CORNERS) {
  foreach min_max {max min} {
    set handle [open $paths_file a]
    puts $handle "\n$corner $min_max"
    close $handle
    report_checks -path_delay $min_max -corner $corner -format end \
      -group_path_count 10 >> $paths_file
  }
}
