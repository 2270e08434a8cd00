`verilator_config

// A netlist has no parameters, so the overrides of mxu_top, and those of mxu_pack on its
// parts, find none. The netlists are synthesized at the values of those overrides at two
// rows, which syn/gls/param_check.py confirms before every gate-level build. A port that
// is not found is still an error.
lint_off -rule PINNOTFOUND -file "*rtl/top/mxu_top.sv" -match "Parameter not found: *"
lint_off -rule PINNOTFOUND -file "*rtl/pack/mxu_pack.sv" -match "Parameter not found: *"
