# ============================================================================
# read_list.tcl : file list reader for the synthesis scripts
# ============================================================================

# Nested -f, -G parameters and // comments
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
