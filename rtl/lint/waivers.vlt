`verilator_config

/* the concurrent assertions sample the reset in their disable iff clauses, which
   verilator counts as a synchronous use of a reset that is otherwise asynchronous */
lint_off -rule SYNCASYNCNET -file "*rtl/*" -match "*: 'rst_ni'"
lint_off -rule SYNCASYNCNET -file "*rtl/common/mxu_rst_sync.sv"
