`verilator_config

/* a unit linted alone uses only part of the packages */
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/mxu_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/math/mxu_math_pkg.sv"
