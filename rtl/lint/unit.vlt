`verilator_config

/* a unit linted alone uses only part of the package */
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/mxu_pkg.sv"
