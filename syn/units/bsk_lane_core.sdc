# ============================================================================
# bsk_lane_core.sdc : feed-through budget of the lane core
# ============================================================================

# A job's stop and the scoreboard's stall hold the lanes' requests and the
# key beat's ready in the cycle they arrive. The stop comes from a register
# of the dispatch at 40% of the period, and the scoreboard hands its stall
# registers over by 30% (see its fragment), which also gives the shared
# stall's fan-out to every lane 70%. The outputs that these reach leave 40%
# to the registers that take them. The key beat's ready passes through the
# fetch scheduler as well, which takes its share from the command
# processor's side (see the fetch scheduler's fragment).
set stall_arrival   [expr {0.30 * $clock_period}]
set stall_inputs    [get_ports {sb.stall sb.stall_lanes* sb.stall_shared}]
set through_inputs  [get_ports {job.stop}]
set through_outputs [get_ports {key_beat.ready sb.rd_valid sb.wr_valid lb.lb_valid
                                beat_result.valid query_rd.req_valid}]

set_input_delay  -max $stall_arrival        -clock clk_ports $stall_inputs
set_input_delay  -max $stall_arrival        -clock clk_through -add_delay $stall_inputs
set_input_delay  -min $port_min             -clock clk_through -add_delay $stall_inputs
set_input_delay  -max $through_side_outside -clock clk_ports $through_inputs
set_input_delay  -max $through_side_outside -clock clk_through -add_delay $through_inputs
set_input_delay  -min $port_min             -clock clk_through -add_delay $through_inputs
set_output_delay -max $through_side_outside -clock clk_ports $through_outputs
set_output_delay -max $through_side_outside -clock clk_through -add_delay $through_outputs
set_output_delay -min $port_min             -clock clk_through -add_delay $through_outputs
