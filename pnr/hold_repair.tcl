# ============================================================================
# hold_repair.tcl : second hold repair after the clock tree
# ============================================================================

# Units that take wide buses straight into registers at their ports, such as
# the large build's cluster job registers and scoreboard tables, need more
# hold buffers than the flow's repair allows, which stops at a fifth of the
# instances. Where hold still misses after that repair, it is run again with
# a higher cap. Units that already meet hold are left as they are.
set hold_margin [expr {$::env(HOLD_SLACK_MARGIN) * 1e-12}]
set hold_slack  [sta::worst_slack_cmd min]

if {$hold_slack < $hold_margin} {
  puts "hold_repair: worst hold slack [format %.1f [expr {$hold_slack * 1e12}]] ps, repairing again"
  repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 60 \
    -warn_on_max_buffer_count -verbose
  detailed_placement
  check_placement -verbose
}
