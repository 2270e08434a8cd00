`verilator_config

/* the concurrent assertions sample the reset in their disable iff clauses, which
   verilator counts as a synchronous use of a reset that is otherwise asynchronous */
lint_off -rule SYNCASYNCNET -file "*rtl/top/mxu_top.sv"
lint_off -rule SYNCASYNCNET -file "*rtl/common/mxu_rst_sync.sv"

/* the unpack package holds the class that sizes its types by the write rows */
lint_off -rule DECLFILENAME -file "*rtl/unpack/mxu_unpack_pkg.sv" -match "*CLASS name: 'unpack_types'"
