# ============================================================================
# through.tcl : input ports that reach each output through logic alone
# ============================================================================

foreach lib $::env(THROUGH_LIBS) {
  read_liberty $lib
}
read_verilog $::env(THROUGH_NETLIST)
link_design $::env(THROUGH_TOP)

# ----------------------------------------------------------------------------
# Fan-in of every output, stopped at registers
# ----------------------------------------------------------------------------

set inputs [dict create]
foreach port [get_ports -filter "direction == input" *] {
  dict set inputs [get_full_name $port] 1
}

# Bits of one bus are listed once, as the bus
set pairs [dict create]
foreach output [get_ports -filter "direction == output" *] {
  set output_name [regsub {\[[0-9]+\]$} [get_full_name $output] {}]
  foreach start [get_fanin -to $output -startpoints_only -flat] {
    set start_name [get_full_name $start]
    if {[dict exists $inputs $start_name]} {
      dict set pairs $output_name [regsub {\[[0-9]+\]$} $start_name {}] 1
    }
  }
}

set handle [open $::env(THROUGH_OUT) w]
foreach output_name [lsort [dict keys $pairs]] {
  puts $handle "$output_name <- [join [lsort [dict keys [dict get $pairs $output_name]]] { }]"
}
close $handle
