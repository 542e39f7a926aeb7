# ============================================================================
# bsk_attn_glue.sdc : block ports and feed-through budget of the glue
# ============================================================================

# The glue holds the block's own ports of the append stream and the write
# master, and its other ports face the boxes of the other units. Box ports
# are named after the box pin that they meet (u_writeback__m_axi_wready),
# so they exist in the layout only. In the glue's synthesis the boxes are
# black boxes, and the -quiet lists below are empty there.

# ----------------------------------------------------------------------------
# Block ports
# ----------------------------------------------------------------------------

# The block's own constraints give the system 60% of the period outside on
# every port, 50 ps as the minimum delay and a quarter of the period for the
# reset synchronizer
set block_outside [expr {0.60 * $clock_period}]
set block_min     50
set block_reset   [expr {0.25 * $clock_period}]

set block_inputs  [get_ports -quiet -filter {direction == input} {s_axis_* s_axil_* m_axi_*}]
set block_outputs [get_ports -quiet -filter {direction == output} {s_axis_* s_axil_* m_axi_* irq}]

set_input_delay  -max $block_outside -clock clk_ports $block_inputs
set_input_delay  -min $block_min     -clock clk_ports $block_inputs
set_input_delay  -max $block_outside -clock clk_through -add_delay $block_inputs
set_input_delay  -min $block_min     -clock clk_through -add_delay $block_inputs
set_output_delay -max $block_outside -clock clk_ports $block_outputs
set_output_delay -min $block_min     -clock clk_ports $block_outputs
set_output_delay -max $block_outside -clock clk_through -add_delay $block_outputs
set_output_delay -min $block_min     -clock clk_through -add_delay $block_outputs

# The reset passes through the glue to the boxes, whose reset ports keep the
# register-side 40%, so the distribution in the glue gets 15%
set_input_delay  -max $block_reset   -clock clk_ports [get_ports rst_n]
set_input_delay  -min $block_min     -clock clk_ports [get_ports rst_n]
set_input_delay  -max $block_reset   -clock clk_through -add_delay [get_ports rst_n]
set_input_delay  -min $block_min     -clock clk_through -add_delay [get_ports rst_n]

# ----------------------------------------------------------------------------
# Idle and fault merges, write address ready
# ----------------------------------------------------------------------------

# The cluster's idle is the AND of the units' idle registers, the fault
# merge passes the granted source's valid and record to the command
# processor, and the write arbiter's pick decodes the writeback's address
# valid into its ready. In the large build the clusters' value stalls are
# ORed into the command processor's event. These inputs come from registers
# and arrive at 40% of the period, and the outputs leave 40% to the
# registers beyond.
set through_inputs  [get_ports -quiet {*__idle* *__lanes_idle* *__loader_idle* u_bt_xlate__fault_valid
                                       u_bt_xlate__fault_rec* u_fetch_sched__fault_valid
                                       u_fetch_sched__fault_rec* u_writeback__fault_valid
                                       u_writeback__fault_rec* u_writeback__m_axi_awvalid
                                       *__value_stall}]
set through_outputs [get_ports -quiet {u_cmd_proc__cluster_idle* u_cmd_proc__fault_valid
                                       u_cmd_proc__fault_rec* u_bt_xlate__fault_ready
                                       u_fetch_sched__fault_ready u_writeback__fault_ready
                                       u_writeback__m_axi_awready u_cmd_proc__perf_value_stall}]

set_input_delay  -max $through_side_outside -clock clk_ports $through_inputs
set_input_delay  -max $through_side_outside -clock clk_through -add_delay $through_inputs
set_input_delay  -min $port_min             -clock clk_through -add_delay $through_inputs
set_output_delay -max $through_side_outside -clock clk_ports $through_outputs
set_output_delay -max $through_side_outside -clock clk_through -add_delay $through_outputs
set_output_delay -min $port_min             -clock clk_through -add_delay $through_outputs

# The command processor hands its fault ready on at 50% of the period, and
# the merge's grant takes it to the sources by 60%
set fault_ready_inside [expr {0.50 * $clock_period}]
set fault_ready_input  [get_ports -quiet {u_cmd_proc__fault_ready}]

set_input_delay  -max $fault_ready_inside -clock clk_ports $fault_ready_input
set_input_delay  -max $fault_ready_inside -clock clk_through -add_delay $fault_ready_input
set_input_delay  -min $port_min           -clock clk_through -add_delay $fault_ready_input

# ----------------------------------------------------------------------------
# Write data and response channels
# ----------------------------------------------------------------------------

# The arbiter selects the writeback's data and response ready onto the
# block's ports, which leave the system 60% of the period. The writeback
# hands them over by 30% (see its fragment), and the ready, valid and
# response that the system returns at 60% reach the writeback by 70%, also
# where synthesis puts a buffer on the response ID or code.
set writeback_arrival [expr {0.30 * $clock_period}]
set writeback_outside [expr {0.30 * $clock_period}]
set writeback_inputs  [get_ports -quiet {u_writeback__m_axi_wvalid u_writeback__m_axi_wdata*
                                         u_writeback__m_axi_wstrb* u_writeback__m_axi_wlast
                                         u_writeback__m_axi_bready}]
set writeback_outputs [get_ports -quiet {u_writeback__m_axi_wready u_writeback__m_axi_bvalid
                                         u_writeback__m_axi_bid* u_writeback__m_axi_bresp*}]

set_input_delay  -max $writeback_arrival -clock clk_ports $writeback_inputs
set_input_delay  -max $writeback_arrival -clock clk_through -add_delay $writeback_inputs
set_input_delay  -min $port_min          -clock clk_through -add_delay $writeback_inputs
set_output_delay -max $writeback_outside -clock clk_ports $writeback_outputs
set_output_delay -max $writeback_outside -clock clk_through -add_delay $writeback_outputs
set_output_delay -min $port_min          -clock clk_through -add_delay $writeback_outputs
