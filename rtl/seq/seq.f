rtl/seq/mxu_seq_loop.sv
rtl/seq/mxu_seq_hazard.sv
rtl/seq/mxu_seq.sv
