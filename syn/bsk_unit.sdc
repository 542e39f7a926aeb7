# ============================================================================
# bsk_unit.sdc : clock and port budget of one unit, ASAP7 units (ps)
# ============================================================================

# ----------------------------------------------------------------------------
# Clocks
# ----------------------------------------------------------------------------

set clock_period 2604

create_clock -name clk -period $clock_period [get_ports clk]

# A unit port faces a register of a neighbouring unit on the same clock tree,
# so port delays are given on a virtual clock that the router aligns with
# the tree. On the real clock every input would need a hold buffer to cover
# the tree's insertion delay.
create_clock -name clk_ports -period $clock_period

set_clock_uncertainty -setup 50 [get_clocks {clk clk_ports}]

# Hold compares the same edge, where jitter cancels, and after the tree the
# propagated clock carries each corner's insertion delay and skew. The 10 ps
# cover variation on the unshared branches of the tree, for which the
# platform's libraries carry no derate. Hold is repaired only after the tree.
set_clock_uncertainty -hold 10 [get_clocks {clk clk_ports}]

# ----------------------------------------------------------------------------
# Port budget
# ----------------------------------------------------------------------------

# Each side of a unit border gets 40% of the period, which leaves 20% for a
# ready that is decoded from the valid and payload in the same cycle
set unit_input_max  [expr {0.40 * $clock_period}]
set unit_input_min  50
set unit_output_max [expr {0.40 * $clock_period}]
set unit_output_min 50

set_input_delay  -max $unit_input_max  -clock clk_ports [all_inputs -no_clocks]
set_input_delay  -min $unit_input_min  -clock clk_ports [all_inputs -no_clocks]
set_output_delay -max $unit_output_max -clock clk_ports [all_outputs]
set_output_delay -min $unit_output_min -clock clk_ports [all_outputs]

# The reset comes from the system's reset synchronizer beside the block, as
# in the block's own constraints, so it keeps their quarter period. The rest
# covers the reset tree across a large unit and the reset term that keeps
# every valid and ready output low.
set_input_delay -max [expr {0.25 * $clock_period}] -clock clk_ports [get_ports rst_n]

set_load 2.0 [all_outputs]

# ----------------------------------------------------------------------------
# Exceptions
# ----------------------------------------------------------------------------

# A path from an input straight to an output (the reset term on every valid
# and ready) runs between registers of two neighbours. The virtual clock has
# one latency that spans the trees of both corners, so alone the unit reads
# the hold of such a path as a miss of up to that spread. Its hold is left to
# the block, and its setup stays timed.
set_false_path -hold -from [all_inputs -no_clocks] -to [all_outputs]
