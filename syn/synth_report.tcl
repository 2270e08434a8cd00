# engine timing after synthesis, with the separately synthesized units linked in; runs in
# OpenSTA, which links without a floorplan database
source [file join [file dirname [info script]] sta_procs.tcl]
define_corners WC BC
foreach lib $::env(WC_LIB_FILES) {
  read_liberty -corner WC $lib
}
foreach lib $::env(BC_LIB_FILES) {
  read_liberty -corner BC $lib
}

# the units repeated in the math array are linked as timing models, see timing_model.tcl
set models [expr { [info exists ::env(MXU_MODELS)] ? $::env(MXU_MODELS) : "" }]
set model_figures [dict create]
foreach unit $models {
  foreach corner {WC BC} {
    read_liberty -corner $corner [file join $::env(MXU_MODEL_DIR) $unit.$corner.lib]
  }
  set in [open [file join $::env(MXU_MODEL_DIR) $unit.figures] r]
  dict set model_figures $unit [read $in]
  close $in
  foreach key {cells area reg2reg paths hold hold_path} {
    if { ![dict exists [dict get $model_figures $unit] $key] } {
      fail "no $key in the figures of $unit"
    }
  }
}

foreach netlist $::env(MXU_NETLISTS) {
  read_netlist $netlist
}
link_design $::env(DESIGN_NAME)
read_sdc $::env(SDC_FILE)

# the reset tree is not buffered before placement, so only data pins are timed here
set sta_recovery_removal_checks_enabled 0

set registers [all_registers]
set inputs [all_inputs -no_clocks]
group_path -name reg2reg -from $registers -to $registers
group_path -name in2reg -from $inputs -to $registers
group_path -name reg2out -from $registers -to [all_outputs]
group_path -name in2out -from $inputs -to [all_outputs]
set groups {reg2reg in2reg reg2out in2out}

proc add_area { table_name key area } {
  upvar $table_name table
  if { [dict exists $table $key] } {
    set area [expr { [dict get $table $key] + $area }]
  }
  dict set table $key $area
}

# cells and area per unit; an instance of a timing model counts the cells of its netlist
set model_insts [dict create]
set missing {}
set unit_cells [dict create]
set unit_area [dict create]
foreach inst [get_cells -hierarchical *] {
  if { [get_property $inst is_hierarchical] } {
    continue
  }
  # a module without a netlist is linked as a black box, which has no library cell
  set lib_cell [get_lib_cells -quiet -of_objects $inst]
  if { [llength $lib_cell] != 1 || [catch { get_property $lib_cell area } area]
    || ![string is double -strict $area] } {
    if { [info exists ::env(MXU_PARTIAL)] && $::env(MXU_PARTIAL) } {
      lappend missing [get_full_name $inst]
      continue
    }
    fail "no netlist for [get_full_name $inst]"
  }
  set cells 1
  set module [get_property $inst ref_name]
  if { [dict exists $model_figures $module] } {
    dict incr model_insts $module
    set cells [dict get $model_figures $module cells]
    set area [dict get $model_figures $module area]
  }
  set path [split [get_full_name $inst] /]
  set unit [expr { [llength $path] > 1 ? [lindex $path 0] : "(top)" }]
  dict incr unit_cells $unit $cells
  add_area unit_area $unit $area
}

set out [open $::env(MXU_SUMMARY) w]
puts $out [string trim "$::env(DESIGN_NAME) $::env(MXU_PARAMS)"]
puts $out "synthesized for ASAP7, timed without wires"
if { [llength $missing] > 0 } {
  puts $out "partial: no netlist for [join $missing {, }]"
}
puts $out ""
puts $out "cells per unit"
set total_cells 0
set total_area 0.0
foreach unit [lsort [dict keys $unit_cells]] {
  set cells [dict get $unit_cells $unit]
  set area [dict get $unit_area $unit]
  incr total_cells $cells
  set total_area [expr { $total_area + $area }]
  set inst [get_cells -quiet $unit]
  set module [expr { [llength $inst] ? [get_property $inst ref_name] : "" }]
  puts $out [format "  %-16s %-28s %9d cells %11.1f um2" $unit $module $cells $area]
}
puts $out [format "  %-45s %9d cells %11.1f um2" total $total_cells $total_area]

# each repeated unit is linked as a timing model, which holds the paths through its
# ports only, so its own register-to-register paths are reported from its netlist
foreach module $models {
  if { ![dict exists $model_insts $module] } {
    fail "no instance of $module"
  }
  set figures [dict get $model_figures $module]
  puts $out [format "  %-16s %4d instances of %7d cells %11.1f um2, linked as a timing model" \
    $module [dict get $model_insts $module] [dict get $figures cells] [dict get $figures area]]
}

# setup per path group at the slow corner, and any path the groups above miss
puts $out ""
puts $out "setup at WC, per path group (margin: $wire_margin ps of slack kept for wires)"
foreach clock [get_clocks *] {
  lappend groups [get_name $clock]
}
set group_line "  %-12s WNS %9s ps  TNS %11s ps  %6d of %6d endpoints failing, %6d under margin"
foreach group $groups {
  set ends [find_timing_paths -path_delay max -corner WC -path_group $group \
    -group_path_count 1000000 -endpoint_path_count 1]
  if { [llength $ends] == 0 } {
    puts $out [format "  %-12s no path" $group]
    continue
  }
  lassign [group_figures $ends] wns tns failing count short
  puts $out [format $group_line $group $wns $tns $failing $count $short]
}
if { [llength $models] > 0 } {
  puts $out "register to register inside one instance of each timing model"
}
foreach module $models {
  lassign [dict get $model_figures $module reg2reg] wns tns failing count short
  puts $out [format $group_line $module $wns $tns $failing $count $short]
}

# worst setup paths, one per endpoint, with those inside the repeated units
puts $out ""
puts $out "worst setup paths at WC"
puts $out [format "  %9s %5s  %s" "slack ps" depth "start -> end"]
set worst [find_timing_paths -path_delay max -corner WC -group_path_count 20 \
  -endpoint_path_count 1 -sort_by_slack]
if { [llength $worst] == 0 } {
  fail "no setup path"
}
set rows {}
# the levels inside a timing model are not counted, so its end of a path is marked
proc path_point { pin } {
  global model_figures
  # a port has no cell
  set cell [get_cells -quiet -of_objects $pin]
  if { [llength $cell] == 1 } {
    set module [get_property $cell ref_name]
    if { [dict exists $model_figures $module] } {
      return "[get_full_name $pin] (in the $module model)"
    }
  }
  return [get_full_name $pin]
}
foreach path_end [lrange $worst 0 19] {
  lappend rows [list [ps [get_property $path_end slack]] [path_depth $path_end] \
    "[path_point [get_property $path_end startpoint]] -> [path_point [get_property $path_end endpoint]]"]
}
foreach module $models {
  foreach path [dict get $model_figures $module paths] {
    lassign $path slack depth start end
    lappend rows [list $slack $depth "$start -> $end (inside every $module)"]
  }
}
foreach row [lrange [lsort -real -index 0 $rows] 0 19] {
  lassign $row slack depth text
  puts $out [format "  %9s %5d  %s" $slack $depth $text]
}

# worst setup path per pair of units, by the unit of the start and of the end point
proc point_unit { pin } {
  set path [split [get_full_name $pin] /]
  if { [llength $path] == 1 } {
    return "(port)"
  }
  set inst [get_cells -quiet [lindex $path 0]]
  if { [llength $inst] == 1 && ![get_property $inst is_hierarchical] } {
    return "(top)"
  }
  return [lindex $path 0]
}
set ends [find_timing_paths -path_delay max -corner WC -group_path_count 1000000 \
  -endpoint_path_count 1 -sort_by_slack]
set pairs [dict create]
foreach path_end $ends {
  set slack [ps [get_property $path_end slack]]
  set key [list [point_unit [get_property $path_end startpoint]] \
    [point_unit [get_property $path_end endpoint]]]
  if { ![dict exists $pairs $key] } {
    dict set pairs $key [list $slack [path_depth $path_end] 0]
  }
  if { $slack < $wire_margin } {
    dict set pairs $key [lreplace [dict get $pairs $key] 2 2 \
      [expr { [lindex [dict get $pairs $key] 2] + 1 }]]
  }
}
puts $out ""
puts $out "worst setup path at WC per pair of units, one path per endpoint"
puts $out [format "  %-16s %-16s %9s %5s %s" start end "slack ps" depth "endpoints under margin"]
foreach key [lsort [dict keys $pairs]] {
  lassign $key start end
  lassign [dict get $pairs $key] slack depth short
  puts $out [format "  %-16s %-16s %9s %5d %d" $start $end $slack $depth $short]
}

# hold at the fast corner
puts $out ""
set hold [find_timing_paths -path_delay min -corner BC -group_path_count 1000000 \
  -endpoint_path_count 1 -sort_by_slack]
if { [llength $hold] == 0 } {
  fail "no hold path"
}
set hold_tns 0.0
foreach path_end $hold {
  set slack [get_property $path_end slack]
  if { $slack < 0 } {
    set hold_tns [expr { $hold_tns + $slack }]
  }
}
set hold_worst [lindex $hold 0]
puts $out [format "hold at BC  WNS %s ps  TNS %s ps" [ps [get_property $hold_worst slack]] \
  [ps $hold_tns]]
puts $out "  [get_full_name [get_property $hold_worst startpoint]] ->\
  [get_full_name [get_property $hold_worst endpoint]]"
foreach module $models {
  lassign [dict get $model_figures $module hold] wns tns
  lassign [dict get $model_figures $module hold_path] start end
  puts $out [format "  inside one %s  WNS %s ps  TNS %s ps" $module $wns $tns]
  puts $out "    $start -> $end"
}
puts $out ""
puts $out "report complete"
close $out

report_checks -path_delay max -corner WC -group_path_count 3 -format full -digits 1 \
  -fields {fanout}
report_checks -path_delay min -corner BC -format full -digits 1
