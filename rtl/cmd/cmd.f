rtl/cmd/mxu_cmd_check.sv
rtl/cmd/mxu_cmd_pool.sv
rtl/cmd/mxu_sem.sv
rtl/cmd/mxu_cmd.sv
