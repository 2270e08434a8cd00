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

# the aim is 2.1 ns of logic in the 2.5 ns clock, and 50 ps of the 400 ps left for
# wires is already the clock uncertainty in the slack
set wire_margin 350

proc fail { message } {
  puts stderr "synthesis timing: $message"
  exit 1
}

# slacks come in the user unit, ps
proc ps { value } {
  if { ![string is double -strict $value] } {
    fail "unparsed slack $value"
  }
  return [format "%.1f" $value]
}

# worst slack, total negative slack, failing and short endpoints of a group of paths,
# one path per endpoint
proc group_figures { ends } {
  global wire_margin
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
  return [list $wns [ps $tns] $failing [llength $ends] $short]
}
