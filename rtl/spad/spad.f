rtl/spad/mxu_spad_pkg.sv
rtl/spad/mxu_spad_arb.sv
rtl/spad/mxu_spad_mux.sv
rtl/spad/mxu_spad_xbar.sv
rtl/spad/mxu_spad_bank.sv
rtl/spad/mxu_spad_read_return.sv
rtl/spad/mxu_spad_access.sv
rtl/spad/mxu_spad_return.sv
rtl/spad/mxu_spad.sv
