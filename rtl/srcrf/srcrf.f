rtl/srcrf/mxu_srcrf_bank.sv
rtl/srcrf/mxu_srcrf.sv
