# ============================================================================
# bsk_writeback.sdc : feed-through budget of the writeback
# ============================================================================

# ----------------------------------------------------------------------------
# Handshakes decoded in the cycle
# ----------------------------------------------------------------------------

# A record request is taken as it arrives, and an accumulator chunk's valid
# shows at once on the done link unless its cluster's stop masks it. These
# inputs come from registers of the command processor and the V unit and
# arrive at 40% of the period, and the outputs leave 40% to the command
# processor's registers.
set through_inputs  [get_ports {rec.req_valid acc*.valid job*.stop}]
set through_outputs [get_ports {rec.req_ready wb_done.entered}]

set_input_delay  -max $through_side_outside -clock clk_ports $through_inputs
set_input_delay  -max $through_side_outside -clock clk_through -add_delay $through_inputs
set_input_delay  -min $port_min             -clock clk_through -add_delay $through_inputs
set_output_delay -max $through_side_outside -clock clk_ports $through_outputs
set_output_delay -max $through_side_outside -clock clk_through -add_delay $through_outputs
set_output_delay -min $port_min             -clock clk_through -add_delay $through_outputs

# ----------------------------------------------------------------------------
# Write data and response channels
# ----------------------------------------------------------------------------

# The write arbiter in the glue passes the data and response channels to the
# block's ports through a select, and the block gives the system 60% of the
# period on each side. These outputs therefore leave the writeback by 30%,
# and the ready, valid and response that come back arrive at 70%.
set arbiter_outside [expr {0.70 * $clock_period}]
set arbiter_inside  [expr {0.70 * $clock_period}]
set arbiter_outputs [get_ports {m_axi_wvalid m_axi_wdata* m_axi_wstrb* m_axi_wlast m_axi_bready}]
set arbiter_inputs  [get_ports {m_axi_wready m_axi_bvalid m_axi_bid* m_axi_bresp*}]

set_output_delay -max $arbiter_outside -clock clk_ports $arbiter_outputs
set_output_delay -max $arbiter_outside -clock clk_through -add_delay $arbiter_outputs
set_output_delay -min $port_min        -clock clk_through -add_delay $arbiter_outputs
set_input_delay  -max $arbiter_inside  -clock clk_ports $arbiter_inputs
set_input_delay  -max $arbiter_inside  -clock clk_through -add_delay $arbiter_inputs
set_input_delay  -min $port_min        -clock clk_through -add_delay $arbiter_inputs

# ----------------------------------------------------------------------------
# Record response
# ----------------------------------------------------------------------------

# The command processor decodes its fault ready from the record response in
# the cycle, and the glue's fault merge passes it on, so the response leaves
# its registers here by 30% of the period
set response_outside [expr {0.70 * $clock_period}]
set response_outputs [get_ports {rec.rsp_valid rec.rsp_fault rec.rsp_err}]

set_output_delay -max $response_outside -clock clk_ports $response_outputs
set_output_delay -max $response_outside -clock clk_through -add_delay $response_outputs
set_output_delay -min $port_min         -clock clk_through -add_delay $response_outputs
