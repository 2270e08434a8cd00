# slow-corner timing of the synthesized engine, with the separately synthesized units linked in
foreach lib $::env(WC_LIB_FILES) {
  read_liberty $lib
}
foreach netlist $::env(MXU_NETLISTS) {
  read_verilog $netlist
}
link_design $::env(DESIGN_NAME)
read_sdc $::env(SDC_FILE)

# the reset tree is not buffered before placement, so only data pins are timed here
set sta_recovery_removal_checks_enabled 0

# leaf cells per unit, and per instance of each repeated unit
set repeated {mxu_lane mxu_combine}
set repeated_insts [dict create]
foreach module $repeated {
  foreach inst [get_cells -quiet -hierarchical -filter "ref_name == $module"] {
    dict set repeated_insts [get_full_name $inst] $module
  }
}
set unit_cells [dict create]
set module_cells [dict create]
foreach inst [get_cells -hierarchical *] {
  if { [get_property $inst is_hierarchical] } {
    continue
  }
  set path [split [get_full_name $inst] /]
  set unit [expr { [llength $path] > 1 ? [lindex $path 0] : "(top)" }]
  dict incr unit_cells $unit
  set prefix ""
  foreach part [lrange $path 0 end-1] {
    set prefix [expr { $prefix == "" ? $part : "$prefix/$part" }]
    if { [dict exists $repeated_insts $prefix] } {
      dict incr module_cells [dict get $repeated_insts $prefix]
      break
    }
  }
}

set out [open $::env(MXU_SUMMARY) w]
puts $out "mxu_top, ROWS = 8, synthesized for ASAP7, timed at the slow corner (WC) without wires"
puts $out ""
set total 0
foreach unit [lsort [dict keys $unit_cells]] {
  set cells [dict get $unit_cells $unit]
  incr total $cells
  set inst [get_cells -quiet $unit]
  set module [expr { [llength $inst] ? [get_property $inst ref_name] : "" }]
  puts $out [format "%-16s %-28s %9d cells" $unit $module $cells]
}
puts $out [format "%-45s %9d cells" total $total]
foreach module $repeated {
  set count [llength [lsearch -all [dict values $repeated_insts] $module]]
  if { $count > 0 } {
    set cells [dict get $module_cells $module]
    puts $out [format "%-16s %4d instances of %7d cells" $module $count [expr { $cells / $count }]]
  }
}

set path_end [find_timing_paths -path_delay max -group_path_count 1]
puts $out ""
if { [llength $path_end] == 0 } {
  puts $out "no constrained path"
} else {
  puts $out [format "worst setup slack %.1f ps" [get_property $path_end slack]]
  puts $out "  from [get_full_name [get_property $path_end startpoint]]"
  puts $out "  to   [get_full_name [get_property $path_end endpoint]]"
}
puts $out [format "setup TNS %.1f ps" [sta::total_negative_slack -max]]
close $out

report_checks -path_delay max -group_path_count 5 -format end
report_checks -path_delay max -format full -digits 1 -fields {fanout}
