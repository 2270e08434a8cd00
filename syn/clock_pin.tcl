# Clock tree synthesis routes the clock input's net under a non-default rule whose spacing
# pins one track apart do not leave beside it, so the clock pin is placed alone in the
# middle of the bottom edge and the other pins keep half a micron from it.
set block [ord::get_db_block]
set die [$block getDieArea]
set micron [$block getDbUnitsPerMicron]
set middle [expr { ([$die xMin] + [$die xMax]) / 2.0 / $micron }]
set bottom [expr { [$die yMin] / double($micron) }]
place_pin -pin_name clk_i -layer $::env(IO_PLACER_V) -location [list $middle $bottom] \
  -pin_size {0.024 0.084} -force_to_die_boundary
append ::env(PLACE_PINS_ARGS) " -exclude bottom:[expr { $middle - 0.5 }]-[expr { $middle + 0.5 }]"
