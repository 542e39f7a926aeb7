# ============================================================================
# synth_unit.tcl : synthesis of one unit for layout and equivalence
# ============================================================================
#
# Arguments: unit, file list, constraints, output folder, cell libraries,
# macro libraries, thread count, unit parameters (name=value), modules kept
# as black boxes.

lassign $argv unit file_list constraints out_dir cell_libs macro_libs threads unit_params boxes

source [file join [file dirname [info script]] read_list.tcl]

# ----------------------------------------------------------------------------
# Sources and libraries
# ----------------------------------------------------------------------------

# Build parameters of the file list belong to the block's top. A unit takes
# its defaults, and the Makefile gives those that the small build sets apart.
set files [list]
set params [list]
read_list $file_list files params

foreach lib $cell_libs {
  read_liberty $lib
}
set macros [list]
foreach lib $macro_libs {
  read_liberty $lib
  lappend macros [file rootname [file tail $lib]]
}

set options [list -top $unit -define BSK_ASAP7_MACROS=1]
foreach macro $macros {
  lappend options -blackbox $macro
  lappend files rtl/common/macros/$macro.sv
}
foreach param $unit_params {
  lappend options -parameter $param
}

# Units laid out on their own stay boxes in the glue around them
foreach box $boxes {
  lappend options -blackbox $box
}
read_rtl {*}$options {*}$files
set_thread_count $threads

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------

# Registers keep the polarity of the source so that the equivalence check can
# pair them through layout
set_design_rules -same_polarity
link_design $unit
read_sdc $constraints

# The reset net gets its buffer tree at placement, so synthesis times data
# pins only. The router times the reset with the constraints as written.
set_false_path -from [get_ports rst_n]

file mkdir $out_dir
synthesize -effort medium -goal speed -stages $out_dir/stages

# ----------------------------------------------------------------------------
# Netlist, reference and reports
# ----------------------------------------------------------------------------

write_netlist $out_dir/netlist.v
write_reference -findings $out_dir/ref.findings $out_dir/ref.v
report_design_area
report_cell_usage
report_estimate -path_count 4
report_checks -path_count 1
report_wns -max
