# ============================================================================
# bsk_cmd_proc.sdc : feed-through budget of the command processor
# ============================================================================

# ----------------------------------------------------------------------------
# Fault ready
# ----------------------------------------------------------------------------

# The fault ready follows the record writer's response in the same cycle and
# then passes through the fault merge of the glue to the fault sources. The
# writeback hands the response over from its registers at 30% of the period
# (see its fragment). The command processor takes 20% and hands the ready to
# the glue at 50%, which takes the next 10% (see the glue's fragment).
set response_arrival    [expr {0.30 * $clock_period}]
set fault_ready_outside [expr {0.50 * $clock_period}]
set through_inputs      [get_ports {rec.rsp_valid rec.rsp_fault rec.rsp_err}]
set through_outputs     [get_ports {fault.ready}]

set_input_delay  -max $response_arrival     -clock clk_ports $through_inputs
set_input_delay  -max $response_arrival     -clock clk_through -add_delay $through_inputs
set_input_delay  -min $port_min             -clock clk_through -add_delay $through_inputs
set_output_delay -max $fault_ready_outside  -clock clk_ports $through_outputs
set_output_delay -max $fault_ready_outside  -clock clk_through -add_delay $through_outputs
set_output_delay -min $port_min             -clock clk_through -add_delay $through_outputs

# ----------------------------------------------------------------------------
# Performance events
# ----------------------------------------------------------------------------

# The fetch scheduler decodes these events from the read port and the key
# beat's ready in the cycle, so they arrive at 80% of the period. Each one
# goes straight into an event register or through one gate into the drain
# register.
set event_inside [expr {0.80 * $clock_period}]
set event_inputs [get_ports {perf_key_beat* perf_value_beat* perf_read_beats* perf_stopping*}]

set_input_delay -max $event_inside -clock clk_ports $event_inputs
set_input_delay -max $event_inside -clock clk_through -add_delay $event_inputs
set_input_delay -min $port_min     -clock clk_through -add_delay $event_inputs
