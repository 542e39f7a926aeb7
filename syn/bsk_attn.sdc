# ============================================================================
# bsk_attn.sdc : clock and port constraints, ASAP7 units (ps)
# ============================================================================

set clock_period 2604
set input_max    [expr {0.60 * $clock_period}]
set input_min    50
set output_max   [expr {0.60 * $clock_period}]
set output_min   50

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# Data ports
set_input_delay  -max $input_max  -clock clk [all_inputs -no_clocks]
set_input_delay  -min $input_min  -clock clk [all_inputs -no_clocks]
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

# The reset comes from the system's reset synchronizer flop beside the block,
# so it gets a quarter period. That leaves room for the reset term that keeps
# every valid and ready output low while rst_n is low.
set_input_delay -max [expr {0.25 * $clock_period}] -clock clk [get_ports rst_n]
set_input_delay -min $input_min -clock clk [get_ports rst_n]

set_load 2.0 [all_outputs]
