# ============================================================================
# synth.tcl : synthesis and slow-corner timing of one build
# ============================================================================
#
# Arguments: top, file list, constraints, output prefix, cell libraries,
# macro library.

lassign $argv top file_list constraints prefix cell_libs macro_lib

# File lists: nested -f, -G parameters and // comments
proc read_list {path files_var params_var} {
  upvar $files_var files
  upvar $params_var params
  set handle [open $path r]
  set words [list]
  foreach line [split [read $handle] "\n"] {
    regsub {//.*$} $line {} line
    foreach word $line {
      lappend words $word
    }
  }
  close $handle
  for {set i 0} {$i < [llength $words]} {incr i} {
    set word [lindex $words $i]
    if {$word eq "-f"} {
      incr i
      read_list [lindex $words $i] files params
    } elseif {[string match -G* $word]} {
      lappend params [string range $word 2 end]
    } else {
      lappend files $word
    }
  }
}

set files [list]
set params [list]
read_list $file_list files params

foreach lib $cell_libs {
  read_liberty $lib
}
read_liberty $macro_lib

set options [list -top $top -define BSK_ASAP7_MACROS=1 -blackbox fakeregfile_128x64]
foreach param $params {
  lappend options -parameter $param
}
read_rtl {*}$options {*}$files rtl/common/macros/fakeregfile_128x64.sv
set_design_rules -same_polarity
link_design $top
read_sdc $constraints

# The reset net reaches every register and gets its buffer tree only at
# placement, so before that only data pins are timed.
set_false_path -from [get_ports rst_n]

synthesize -effort medium -goal speed

write_verilog $prefix.v
report_design_area
report_estimate -path_count 10
report_checks -path_count 20 -format end
report_checks -path_count 1
report_wns -max
report_tns -max
