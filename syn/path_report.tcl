# setup at WC between two sets of points of one unit's netlist, the worst path from each start
source [file join [file dirname [info script]] sta_procs.tcl]
define_corners WC BC
foreach lib $::env(WC_LIB_FILES) {
  read_liberty -corner WC $lib
}
foreach lib $::env(BC_LIB_FILES) {
  read_liberty -corner BC $lib
}
foreach netlist $::env(MXU_NETLISTS) {
  read_netlist $netlist
}
link_design $::env(DESIGN_NAME)
read_sdc $::env(SDC_FILE)
set sta_recovery_removal_checks_enabled 0

# a start is a port or a pin, an end a pin or a port
set from $::env(MXU_PATH_FROM)
set to $::env(MXU_PATH_TO)
set starts [concat [get_ports -quiet $from] [get_pins -quiet $from]]
set ends [concat [get_pins -quiet $to] [get_ports -quiet $to]]
if { [llength $starts] == 0 } {
  fail "no port or pin matches $from"
}
if { [llength $ends] == 0 } {
  fail "no pin or port matches $to"
}

set out [open $::env(MXU_SUMMARY) w]
puts $out [string trim "$::env(DESIGN_NAME) $::env(MXU_PARAMS)"]
puts $out "setup at WC without wires, from $from ([llength $starts]) to $to ([llength $ends])"
puts $out [format "  %9s %5s %7s  %s" "slack ps" depth depths "start -> worst end"]
set timed 0
foreach start $starts {
  set paths [find_timing_paths -path_delay max -corner WC -from $start -to $ends \
    -group_path_count 1000000 -endpoint_path_count 1 -sort_by_slack]
  if { [llength $paths] == 0 } {
    puts $out [format "  %9s %5s %7s  %s" - - - "[get_full_name $start] (no path)"]
    continue
  }
  incr timed
  set depths {}
  foreach path_end $paths {
    lappend depths [path_depth $path_end]
  }
  set depths [lsort -integer $depths]
  set worst [lindex $paths 0]
  puts $out [format "  %9s %5d %7s  %s -> %s" [ps [get_property $worst slack]] [path_depth $worst] \
    "[lindex $depths 0]-[lindex $depths end]" [get_full_name $start] \
    [get_full_name [get_property $worst endpoint]]]
}
if { $timed == 0 } {
  fail "no path from $from to $to"
}
puts $out ""
puts $out "report complete"
close $out

report_checks -path_delay max -corner WC -from $starts -to $ends -format full -digits 1
