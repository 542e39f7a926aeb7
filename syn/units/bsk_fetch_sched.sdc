# ============================================================================
# bsk_fetch_sched.sdc : feed-through budget of the fetch scheduler
# ============================================================================

# ----------------------------------------------------------------------------
# Handshakes decoded in the cycle
# ----------------------------------------------------------------------------

# These inputs come from registers of the dispatch, the translator, the lane
# core, the scoreboard, the V unit and the append unit, and the outputs that
# they reach go to registers of the same units. Each such input arrives at
# 40% of the period, and each output leaves 40% to the register beyond.
set through_inputs  [get_ports {job*.start job*.stop xlate_epoch append_table.* query*.valid
                                slot*.free_count* vrun*.req_sectors*}]
set through_outputs [get_ports {xlate*.req_valid key_beat*.valid query_rd*.rsp_valid
                                vrun*.beat_valid vrun*.req_ready slot*.reserve_valid
                                tile_ctrl*.open_valid}]

set_input_delay  -max $through_side_outside -clock clk_ports $through_inputs
set_input_delay  -max $through_side_outside -clock clk_through -add_delay $through_inputs
set_input_delay  -min $port_min             -clock clk_through -add_delay $through_inputs
set_output_delay -max $through_side_outside -clock clk_ports $through_outputs
set_output_delay -max $through_side_outside -clock clk_through -add_delay $through_outputs
set_output_delay -min $port_min             -clock clk_through -add_delay $through_outputs

# ----------------------------------------------------------------------------
# Performance events
# ----------------------------------------------------------------------------

# The event outputs go straight into the command processor's event
# registers, which take them at 80% of the period. They are reached from the
# read port's ID and valid, which arrive at the block's 60%, and from the
# key beat's ready, which the lane core decodes from the scoreboard's stall
# and hands on at 60%.
set event_outside [expr {0.20 * $clock_period}]
set event_outputs [get_ports {perf_key_beat* perf_value_beat* perf_read_beats* perf_stopping*}]

set_output_delay -max $event_outside -clock clk_ports $event_outputs
set_output_delay -max $event_outside -clock clk_through -add_delay $event_outputs
set_output_delay -min $port_min      -clock clk_through -add_delay $event_outputs
