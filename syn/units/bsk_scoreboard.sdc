# ============================================================================
# bsk_scoreboard.sdc : port budget of the scoreboard
# ============================================================================

# No data input reaches an output through logic alone. The stall outputs
# come straight from copies of the stall registers and fan out across the
# lane core, where the shared stall gates every lane's stage advance and the
# stall passes on to the key beat's ready. They leave here by 30% of the
# period, so the lane core gets the other 70%.
set stall_outside [expr {0.70 * $clock_period}]
set stall_outputs [get_ports {sb.stall sb.stall_lanes* sb.stall_shared}]

set_output_delay -max $stall_outside -clock clk_ports $stall_outputs
set_output_delay -max $stall_outside -clock clk_through -add_delay $stall_outputs
set_output_delay -min $port_min      -clock clk_through -add_delay $stall_outputs
