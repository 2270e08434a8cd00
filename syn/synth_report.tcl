# engine timing after synthesis, with the separately synthesized units linked in; runs in
# OpenSTA, which links without a floorplan database
define_corners WC BC
foreach lib $::env(WC_LIB_FILES) {
  read_liberty -corner WC $lib
}
foreach lib $::env(BC_LIB_FILES) {
  read_liberty -corner BC $lib
}
# the netlists give parameter values on the instances of black boxes, which the timer's
# Verilog reader refuses, so a copy without them is read
proc read_netlist { netlist } {
  set build [lindex [file split $netlist] end-2]
  set copy [file join $::env(RESULTS_DIR) "$build.linked.v"]
  set in [open $netlist r]
  set out [open $copy w]
  set head ""
  while { [gets $in line] >= 0 } {
    if { $head != "" } {
      if { [regexp {^\s*\) (.*)$} $line -> rest] } {
        puts $out "$head $rest"
        set head ""
      }
    } elseif { ![regexp {^(\s*\S+) #\($} $line -> head] } {
      puts $out $line
    }
  }
  close $in
  close $out
  read_verilog $copy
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

proc fail { message } {
  puts stderr "synth_report: $message"
  exit 1
}

# slacks come in the user unit, ps
proc ps { value } {
  if { ![string is double -strict $value] } {
    fail "unparsed slack $value"
  }
  return [format "%.1f" $value]
}

# cell levels between the start and end points
proc path_depth { path_end } {
  set points [get_property $path_end points]
  set depth 0
  foreach point [lrange $points 1 end-1] {
    if { [get_property [get_property $point pin] direction] == "output" } {
      incr depth
    }
  }
  return $depth
}

proc add_area { table_name key area } {
  upvar $table_name table
  if { [dict exists $table $key] } {
    set area [expr { [dict get $table $key] + $area }]
  }
  dict set table $key $area
}

# cells and area per unit, and per instance of each repeated unit
set repeated [expr { [info exists ::env(MXU_REPEATED)] ? $::env(MXU_REPEATED) : "" }]
set repeated_insts [dict create]
foreach module $repeated {
  foreach inst [get_cells -quiet -hierarchical -filter "ref_name == $module"] {
    dict set repeated_insts [get_full_name $inst] $module
  }
}
set missing {}
set unit_cells [dict create]
set unit_area [dict create]
set module_cells [dict create]
set module_area [dict create]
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
  set path [split [get_full_name $inst] /]
  set unit [expr { [llength $path] > 1 ? [lindex $path 0] : "(top)" }]
  dict incr unit_cells $unit
  add_area unit_area $unit $area
  set prefix ""
  foreach part [lrange $path 0 end-1] {
    set prefix [expr { $prefix == "" ? $part : "$prefix/$part" }]
    if { [dict exists $repeated_insts $prefix] } {
      set module [dict get $repeated_insts $prefix]
      dict incr module_cells $module
      add_area module_area $module $area
      break
    }
  }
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
foreach module $repeated {
  set count [llength [lsearch -all [dict values $repeated_insts] $module]]
  if { $count == 0 } {
    fail "no instance of $module"
  }
  puts $out [format "  %-16s %4d instances of %7d cells %11.1f um2" $module $count \
    [expr { [dict get $module_cells $module] / $count }] \
    [expr { [dict get $module_area $module] / $count }]]
}

# setup per path group at the slow corner
puts $out ""
# the aim is 2.1 ns of logic in the 2.5 ns clock, and 50 ps of the 400 ps left for
# wires is already the clock uncertainty in the slack
set wire_margin 350
puts $out "setup at WC, per path group (margin: $wire_margin ps of slack kept for wires)"
foreach group $groups {
  set ends [find_timing_paths -path_delay max -corner WC -path_group $group \
    -group_path_count 1000000 -endpoint_path_count 1]
  if { [llength $ends] == 0 } {
    puts $out [format "  %-8s no path" $group]
    continue
  }
  set wns ""
  set tns 0.0
  set failing 0
  set short 0
  foreach path_end $ends {
    set slack [ps [get_property $path_end slack]]
    if { $wns == "" || $slack < $wns } {
      set wns $slack
    }
    if { $slack < 0 } {
      set tns [expr { $tns + $slack }]
      incr failing
    }
    if { $slack < $wire_margin } {
      incr short
    }
  }
  puts $out [format "  %-8s WNS %9s ps  TNS %11s ps  %6d of %6d endpoints failing, %6d under margin" \
    $group $wns [ps $tns] $failing [llength $ends] $short]
}

# worst setup paths, one per endpoint
puts $out ""
puts $out "worst setup paths at WC"
puts $out [format "  %9s %5s  %s" "slack ps" depth "start -> end"]
set worst [find_timing_paths -path_delay max -corner WC -group_path_count 20 \
  -endpoint_path_count 1 -sort_by_slack]
if { [llength $worst] == 0 } {
  fail "no setup path"
}
foreach path_end [lrange $worst 0 19] {
  puts $out [format "  %9s %5d  %s -> %s" [ps [get_property $path_end slack]] \
    [path_depth $path_end] [get_full_name [get_property $path_end startpoint]] \
    [get_full_name [get_property $path_end endpoint]]]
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
puts $out ""
puts $out "report complete"
close $out

report_checks -path_delay max -corner WC -group_path_count 3 -format full -digits 1 \
  -fields {fanout}
report_checks -path_delay min -corner BC -format full -digits 1
