# ============================================================================
# bsk_bt_xlate.sdc : feed-through budget of the translator
# ============================================================================

# A fill's return and a job's stop hold the lookup's ready, and the
# invalidate's start shows at once as busy. These inputs come from registers
# of the fetch scheduler and the dispatch and arrive at 40% of the period,
# and the outputs leave 40% to the registers that take them.
set through_inputs  [get_ports {fill_rd.rsp_valid job*.stop inv_start}]
set through_outputs [get_ports {xlate*.req_ready append_xlate.req_ready inv_busy}]

set_input_delay  -max $through_side_outside -clock clk_ports $through_inputs
set_input_delay  -max $through_side_outside -clock clk_through -add_delay $through_inputs
set_input_delay  -min $port_min             -clock clk_through -add_delay $through_inputs
set_output_delay -max $through_side_outside -clock clk_ports $through_outputs
set_output_delay -max $through_side_outside -clock clk_through -add_delay $through_outputs
set_output_delay -min $port_min             -clock clk_through -add_delay $through_outputs
