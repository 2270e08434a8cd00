# Liberty timing models of a unit repeated in the math array, one per corner, with the
# unit's setup and hold at its inputs and its clock-to-output delays. The model holds no
# register-to-register path, so those are timed here on the netlist and written with
# the unit's size to a figures file that the engine report prints.
source [file join [file dirname [info script]] sta_procs.tcl]
define_corners WC BC
foreach lib $::env(WC_LIB_FILES) {
  read_liberty -corner WC $lib
}
foreach lib $::env(BC_LIB_FILES) {
  read_liberty -corner BC $lib
}
set unit $::env(DESIGN_NAME)
read_netlist $::env(MXU_NETLISTS)
link_design $unit
read_sdc $::env(SDC_FILE)
set sta_recovery_removal_checks_enabled 0

set model_dir $::env(MXU_MODEL_DIR)
file mkdir $model_dir

set cells 0
set area 0.0
foreach inst [get_cells -hierarchical *] {
  if { [get_property $inst is_hierarchical] } {
    continue
  }
  set lib_cell [get_lib_cells -quiet -of_objects $inst]
  if { [llength $lib_cell] != 1 || [catch { get_property $lib_cell area } cell_area]
    || ![string is double -strict $cell_area] } {
    fail "no library cell for [get_full_name $inst]"
  }
  incr cells
  set area [expr { $area + $cell_area }]
}

# a search frees the paths of the one before, so each is read out at once
set registers [all_registers]
set reg2reg [find_timing_paths -path_delay max -corner WC -from $registers -to $registers \
  -group_path_count 1000000 -endpoint_path_count 1 -sort_by_slack]
if { [llength $reg2reg] == 0 } {
  fail "no register-to-register path in $unit"
}
set setup_figures [group_figures $reg2reg]
set paths {}
foreach path_end [lrange $reg2reg 0 19] {
  lappend paths [list [ps [get_property $path_end slack]] [path_depth $path_end] \
    [get_full_name [get_property $path_end startpoint]] \
    [get_full_name [get_property $path_end endpoint]]]
}
set hold [find_timing_paths -path_delay min -corner BC -from $registers -to $registers \
  -group_path_count 1000000 -endpoint_path_count 1 -sort_by_slack]
if { [llength $hold] == 0 } {
  fail "no register-to-register hold path in $unit"
}
set hold_figures [lrange [group_figures $hold] 0 1]
set hold_worst [lindex $hold 0]
set hold_path [list [get_full_name [get_property $hold_worst startpoint]] \
  [get_full_name [get_property $hold_worst endpoint]]]

foreach corner {WC BC} {
  write_timing_model -scene $corner -library_name ${unit}_$corner -cell_name $unit \
    [file join $model_dir $unit.$corner.lib]
}

# the figures file comes last, and the flow takes its presence for success
set out [open [file join $model_dir $unit.figures] w]
puts $out [list cells $cells]
puts $out [list area [format "%.1f" $area]]
puts $out [list reg2reg $setup_figures]
puts $out [list paths $paths]
puts $out [list hold $hold_figures]
puts $out [list hold_path $hold_path]
close $out
