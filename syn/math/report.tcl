foreach lib $::env(LIB_FILES) {
  read_liberty $lib
}
read_verilog $::env(NETLIST)
link_design $::env(DESIGN_NAME)
read_sdc $::env(SDC_FILE)

puts "worst path of $::env(DESIGN_NAME)"
report_checks -path_delay max -format full -digits 1 -fields {fanout}

# worst slack into each group of registers, stage A being u_accum
foreach {stage pattern} $::env(STAGES) {
  set regs [get_cells -quiet $pattern]
  if { [llength $regs] > 0 } {
    set path [lindex [find_timing_paths -to $regs -path_delay max] 0]
    puts [format "stage %-3s arrival %7.1f ps  slack %7.1f ps" $stage \
      [sta::time_sta_ui [$path data_arrival_time]] [sta::time_sta_ui [$path slack]]]
  }
}
report_wns
