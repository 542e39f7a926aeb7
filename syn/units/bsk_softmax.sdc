# ============================================================================
# bsk_softmax.sdc : feed-through budget of the softmax
# ============================================================================

# The survivor ready is decoded from the valid and kind of the scoreboard's
# registered survivor, so these inputs arrive at 40% of the period and the
# ready leaves 40% to the scoreboard's register.
set through_inputs  [get_ports {surv.valid surv.kind*}]
set through_outputs [get_ports {surv.ready}]

set_input_delay  -max $through_side_outside -clock clk_ports $through_inputs
set_input_delay  -max $through_side_outside -clock clk_through -add_delay $through_inputs
set_input_delay  -min $port_min             -clock clk_through -add_delay $through_inputs
set_output_delay -max $through_side_outside -clock clk_ports $through_outputs
set_output_delay -max $through_side_outside -clock clk_through -add_delay $through_outputs
set_output_delay -min $port_min             -clock clk_through -add_delay $through_outputs
