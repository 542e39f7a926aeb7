# ============================================================================
# synth.tcl : synthesis and slow-corner timing of one build
# ============================================================================
#
# Arguments: top, file list, constraints, output prefix, cell libraries,
# macro libraries, thread count, modules kept as units of the area table.

lassign $argv top file_list constraints prefix cell_libs macro_libs threads units

source [file join [file dirname [info script]] read_list.tcl]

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

set options [list -top $top -define BSK_ASAP7_MACROS=1]
foreach macro $macros {
  lappend options -blackbox $macro
  lappend files rtl/common/macros/$macro.sv
}
foreach param $params {
  lappend options -parameter $param
}
read_rtl {*}$options {*}$files
set_thread_count $threads

# Unit borders are kept so that cells and registers can be told per unit
if {[llength $units] > 0} {
  set_keep_hierarchy {*}$units
}

set_design_rules -same_polarity
link_design $top
read_sdc $constraints

# The reset net reaches every register and gets its buffer tree only at
# placement, so before that only data pins are timed.
set_false_path -from [get_ports rst_n]

synthesize -effort medium -goal speed

write_verilog $prefix.v
report_design_area
report_cell_usage
report_estimate -path_count 10
report_checks -path_count 20000 -format end
report_checks -path_count 1
report_wns -max
report_tns -max
