# one clock, 400 MHz; ASAP7 works in picoseconds
set clk_period 2500
set clk_port [get_ports clk_i]
create_clock -name core_clock -period $clk_period $clk_port
# Hold is checked on one edge, where jitter cancels and the propagated tree's own
# skew is already timed, so hold keeps only a small residue.
set setup_uncertainty 50
set_clock_uncertainty -setup $setup_uncertainty [get_clocks core_clock]
set_clock_uncertainty -hold 10 [get_clocks core_clock]

# The neighbouring registers hang on the same clock tree as ours, so port delays are
# measured from the clock at one of our flip-flops rather than from the ideal edge.
# Without this, the tree's insertion delay (up to 300 ps at the slow corner) becomes
# a false hold violation on every input that the hold repair cannot buffer away.
# Before clock tree synthesis the reference pin has no latency and nothing changes.
# A virtual clock would give the same source latency to both corners, although the
# insertion delay at BC is about two thirds of that at WC, so the pin is kept.
set reference_pin ""
foreach pin [all_registers -edge_triggered -clock_pins] {
  if {[string match DFF* [get_property [get_cells -of_objects $pin] ref_name]]} {
    set reference_pin $pin
    break
  }
}
set port_clock [list -clock core_clock]
if {$reference_pin ne ""} {
  lappend port_clock -reference_pin $reference_pin
}

# ports: the surrounding tile registers its side, so each port gets 30% of the
# period as the outside share at the slow corner and a small hold share
set data_inputs [all_inputs -no_clocks]
set_input_delay -max [expr {$clk_period * 0.3}] {*}$port_clock $data_inputs
set_input_delay -min 20 {*}$port_clock $data_inputs
set_output_delay -max [expr {$clk_period * 0.3}] {*}$port_clock [all_outputs]
set_output_delay -min 20 {*}$port_clock [all_outputs]

# dst_i of a combiner comes from the Dst select of its row in mxu_fwd_sel, one and-or
# level behind the read data register of mxu_acc, the combiner's own result register or
# a register of the select, and dst_fwd_i straight from a register there, so their
# outside share is 20% of the period. make synth times the whole path through them in
# the engine.
set dst_share [expr {$clk_period * 0.2}]
set dst_ports [get_ports -quiet {dst_i dst_fwd_i}]
if {[llength $dst_ports] > 0} {
  set_input_delay -max $dst_share {*}$port_clock $dst_ports
}

# The select's side of the same path, in a layout of mxu_fwd_sel. Its dst_o and self_o
# drive those combiner ports, so their outside share is what the combiner keeps, the
# rest of the period less the setup uncertainty, which the path takes only once. The
# select must then deliver them within the combiner's 20%. Its Dst inputs ram_data_i
# and wr_data_i are driven straight from registers (the read data of mxu_acc and the
# combiner's result), so their outside share is a clock-to-output and a wire, 10% of
# the period, and the and-or level keeps the other half of the 20%.
set select_outputs [get_ports -quiet {dst_o self_o}]
if {[llength $select_outputs] > 0} {
  set_output_delay -max [expr {$clk_period - $dst_share - $setup_uncertainty}] {*}$port_clock \
    $select_outputs
  set_input_delay -max [expr {$clk_period * 0.1}] {*}$port_clock [get_ports {ram_data_i wr_data_i}]
}

# rst_ni of the whole block is asserted asynchronously and released through the
# reset synchronizer, so its path into the synchronizer is not a timed data path.
# A unit laid out alone gets the synchronized reset on rst_ni, so there its release
# keeps the port delays and is timed as recovery and removal at every register.
set rst_ports [get_ports -quiet rst_ni]
if {[llength $rst_ports] > 0 && [llength [get_cells -quiet u_rst_sync]] > 0} {
  set_false_path -from $rst_ports
}

# Ports between the parts of the packer, each laid out alone. The driving part's share
# of a port is the input delay of the part it drives, and the rest of the period less
# the setup uncertainty is the output delay of the driving part. make synth times the
# paths through these ports in the engine, without wires.
proc mxu_part_port {outputs inputs share} {
  upvar port_clock port_clock clk_period clk_period setup_uncertainty setup_uncertainty
  foreach name $outputs {
    set found [get_ports -quiet $name]
    if {[llength $found] > 0} {
      set_output_delay -max [expr {$clk_period - $share - $setup_uncertainty}] {*}$port_clock $found
    }
  }
  foreach name $inputs {
    set found [get_ports -quiet $name]
    if {[llength $found] > 0} {
      set_input_delay -max $share {*}$port_clock $found
    }
  }
}

# The ring select comes from registers of mxu_pack_ctrl, the pair flag through the
# command record multiplexer and a compare (about 730 ps after synthesis), and
# mxu_pack_ring decodes it into the selects of 2,048 slot multiplexers (about 440 ps), so
# the control takes 45% of the period.
mxu_part_port ring_sel_o ring_sel_i [expr {$clk_period * 0.45}]
# The pipeline enable is the inverted tail flag of mxu_pack_wq, and the stage registers of
# mxu_pack_ctrl drive their ports directly, so the driver takes 10%.
mxu_part_port pipe_en_o pipe_en_i [expr {$clk_period * 0.1}]
mxu_part_port {stage_o stage_valid_o} {stage_i stage_valid_i} [expr {$clk_period * 0.1}]
# The completion flag of the write queue follows the scratchpad grant, which arrives at
# 30% of the period, through the pop of the queue's head, and mxu_pack_ctrl only counts
# it, so the queue takes 60%.
mxu_part_port last_done_o last_done_i [expr {$clk_period * 0.6}]
# mxu_pack_conv keeps the default port delays, so a lane's inputs leave 30% of the period
# to the parts that drive them, and its results leave 30% to the write queue.
mxu_part_port {lane_valid_o slot_fmt_o out_fmt_o relu_o scale_o stochastic_o reseed_o slot_o} {} \
  [expr {$clk_period * 0.3}]
mxu_part_port {} {result_i lane_sat_i} [expr {$clk_period - $clk_period * 0.3 - $setup_uncertainty}]

# Ports between the parts of the scratchpad, with the same rule. The grants also leave
# mxu_spad for the requesters, which keep 30% of the period, and a read return only
# gates them into its first register, so mxu_spad_access takes the rest less the setup
# uncertainty.
mxu_part_port slot_gnt_o slot_gnt_i [expr {$clk_period - $clk_period * 0.3 - $setup_uncertainty}]
# The read data leaves a macro 218 ps after the clock and, at full depth, passes the
# select of the bank's four macros and the buffers to the registers of 34 slots, so
# mxu_spad_access takes 40%, and the read returns keep the rest for their bank select,
# 32 inputs wide at full size.
mxu_part_port bank_rdata_o bank_rdata_i [expr {$clk_period * 0.4}]
