# ============================================================================
# bsk_unit.sdc : clock and port budget of one unit, ASAP7 units (ps)
# ============================================================================

# ----------------------------------------------------------------------------
# Clocks
# ----------------------------------------------------------------------------

set clock_period 2604

create_clock -name clk -period $clock_period [get_ports clk]

# A unit port faces a register of a neighbouring unit on the same clock tree,
# so paths between a port and a register are timed on a virtual clock that
# the router aligns with the tree. On the real clock every input would need a
# hold buffer to cover the tree's insertion delay.
create_clock -name clk_ports -period $clock_period

# A path from an input straight to an output runs between registers of two
# neighbours, whose trees are balanced with this one at the same corner. It
# is timed on a virtual clock with no latency, because the aligned clock
# carries one early and one late latency across both corners' trees, which
# such a path would read as skew.
create_clock -name clk_through -period $clock_period

set_clock_uncertainty -setup 50 [get_clocks {clk clk_ports clk_through}]

# Hold compares the same edge, where jitter cancels, and after the tree the
# propagated clock carries each corner's insertion delay and skew. The 10 ps
# cover variation on the unshared branches of the tree, for which the
# platform's libraries carry no derate. Hold is repaired only after the tree.
set_clock_uncertainty -hold 10 [get_clocks {clk clk_ports clk_through}]

# ----------------------------------------------------------------------------
# Port budget
# ----------------------------------------------------------------------------

# A register-side port gets 40% of the period inside the unit and 60%
# outside, so a path across a border between two registers uses at most
# 80%. A feed-through takes its share from the 60% outside, and its ports
# get the budgets of the unit's fragment.
set register_side_outside [expr {0.60 * $clock_period}]
set through_side_outside  [expr {0.40 * $clock_period}]

# The minimum delays hand hold across a border at 0 ps, so an output may
# change no earlier than the hold uncertainty after the edge and an input is
# taken to change at the edge itself.
set port_min 0

# After the tree the aligned clock's late latency follows the WC tree, so at
# BC a register's output is held against a neighbour clocked later than any
# register of the BC tree. The minimum output delay of register paths gives
# back 70 ps of that spread, a little less than the smallest gap between the
# late latency and the BC tree's last register measured in the layouts
# (73 ps in the softmax, 122 ps in the threshold unit), so the check stays at
# least as strict as one within the corner. Inputs take no such credit, and
# their hold at WC is timed from the BC tree's first arrival.
set register_output_min 70

set unit_inputs  [all_inputs -no_clocks]
set unit_outputs [all_outputs]

set_input_delay  -max $register_side_outside -clock clk_ports $unit_inputs
set_input_delay  -min $port_min              -clock clk_ports $unit_inputs
set_output_delay -max $register_side_outside -clock clk_ports $unit_outputs
set_output_delay -min $register_output_min   -clock clk_ports $unit_outputs

set_input_delay  -max $register_side_outside -clock clk_through -add_delay $unit_inputs
set_input_delay  -min $port_min              -clock clk_through -add_delay $unit_inputs
set_output_delay -max $register_side_outside -clock clk_through -add_delay $unit_outputs
set_output_delay -min $port_min              -clock clk_through -add_delay $unit_outputs

# Reset comes from the system's reset synchronizer beside the block, which
# the block's own constraints give a quarter of the period. The top level
# distributes it to every unit in another 15%, and the rest of the period
# covers the unit's own reset tree to the data pin of every register.
set reset_outside [expr {0.40 * $clock_period}]

set_input_delay -max $reset_outside -clock clk_ports [get_ports rst_n]
set_input_delay -max $reset_outside -clock clk_through -add_delay [get_ports rst_n]
set_input_delay -min $port_min      -clock clk_through -add_delay [get_ports rst_n]

set_load 2.0 [all_outputs]

# ----------------------------------------------------------------------------
# Exceptions
# ----------------------------------------------------------------------------

# Paths between a port and a register stay on the aligned clock, and paths
# from an input straight to an output on the clock without latency
set_false_path -from [get_clocks clk_ports]   -to [get_clocks {clk_ports clk_through}]
set_false_path -from [get_clocks clk_through] -to [get_clocks {clk clk_ports}]
set_false_path -from [get_clocks clk]         -to [get_clocks clk_through]

# The reset term that keeps a valid or ready output low changes the output
# only while the whole block enters reset. At the edge that ends reset the
# registers behind the term still hold their reset values, so the output
# does not change, and a neighbour that takes a falling output early is
# itself reset at the next edge. An output that hands the reset on to other
# units (in the glue) stays timed.
set reset_term_outputs [get_ports -filter {direction == output && name !~ *rst_n} *]

set_false_path -from [get_ports rst_n] -to $reset_term_outputs
