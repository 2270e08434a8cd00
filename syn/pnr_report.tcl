# sign-off figures of one routed build, read from the final database and its extracted parasitics
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [all_clocks]

proc fmt { value } {
  return [format %.1f $value]
}

# cells without fill, tap and decap, and their area with the macros
set block [ord::get_db_block]
set micron [$block getDbUnitsPerMicron]
set cells 0
set macros 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [$master isFiller] || [$master isEndCap] || [string match "TAPCELL*" [$master getName]] \
    || [string match "DECAP*" [$master getName]] } {
    continue
  }
  if { [$master isBlock] } {
    incr macros
  } else {
    incr cells
  }
  set area [expr { $area + double([$master getWidth]) * [$master getHeight] / $micron / $micron }]
}
set die [$block getDieArea]
set die_area [expr { double([$die dx]) * [$die dy] / $micron / $micron }]

# nets without wires
set unrouted 0
foreach net [$block getNets] {
  if { [$net getSigType] in {POWER GROUND} || [$net isSpecial] } {
    continue
  }
  if { [$net getITermCount] + [$net getBTermCount] < 2 } {
    continue
  }
  if { [$net getWire] == "NULL" } {
    incr unrouted
  }
}

# router violations after the last iteration
set metrics_file $::env(LOG_DIR)/5_2_route.json
set metrics_id [open $metrics_file r]
set metrics [read $metrics_id]
close $metrics_id
if { ![regexp {"detailedroute__route__drc_errors": *([0-9]+)} $metrics -> drc] } {
  error "no router violation count in $metrics_file"
}

# drivers timed without extracted wires; the tree's dummy clock loads drive no net, and an
# unused input port drives a net without loads, which has no wire to extract either
with_output_to_variable annotation { report_parasitic_annotation -report_unannotated }
set unannotated 0
set sections 0
set partial 0
foreach line [split [string trim $annotation] "\n"] {
  set line [string trim $line]
  if { [regexp {^Found [0-9]+ (partially )?unannotated drivers\.$} $line -> partial_word] } {
    incr sections
    set partial [expr { $partial_word ne "" }]
  } elseif { $sections > 0 && [regexp {^[^ ]+$} $line] } {
    set iterm [$block findITerm $line]
    if { $iterm != "NULL" } {
      set net [$iterm getNet]
    } else {
      set bterm [$block findBTerm $line]
      if { $bterm == "NULL" } {
        error "unannotated driver $line is neither a pin nor a port"
      }
      set net [$bterm getNet]
    }
    if { $partial || ($net != "NULL" && [$net getITermCount] + [$net getBTermCount] > 1) } {
      incr unannotated
    }
  } else {
    error "unparsed line in the parasitic annotation report: $line"
  }
}
if { $sections != 2 } {
  error "the parasitic annotation report has $sections of its 2 counts"
}

# both corners, whatever the flow settings list
foreach corner {WC BC} {
  if { $corner ni $::env(CORNERS) } {
    error "corner $corner is not set up"
  }
}

set pass [expr { $unrouted == 0 && $drc == 0 && $unannotated == 0 }]
set figures [list build $::env(DESIGN_NICKNAME) unit $::env(DESIGN_NAME) \
  params $::env(VERILOG_TOP_PARAMS) cells $cells macros $macros area [fmt $area] \
  die_area [fmt $die_area] unrouted $unrouted unannotated $unannotated drc $drc]
foreach corner $::env(CORNERS) {
  foreach check {max min} {
    set wns [sta::worst_slack -corner $corner -$check]
    set tns [sta::total_negative_slack -corner $corner -$check]
    # an unconstrained design reports an infinite slack
    if { abs($wns) > 1e6 } {
      error "no timed $check path at corner $corner"
    }
    set name [expr { $check == "max" ? "setup" : "hold" }]
    lappend figures ${corner}_${name}_wns [fmt $wns] ${corner}_${name}_tns [fmt $tns]
    if { $wns < 0 } {
      set pass 0
    }
  }
}
lappend figures result [expr { $pass ? "pass" : "fail" }]

set out [open $::env(MXU_SUMMARY) w]
puts $out $figures
close $out
puts $figures

foreach corner $::env(CORNERS) {
  foreach check {max min} {
    report_checks -path_delay $check -scenes $corner -format full -digits 1
  }
}
