[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 20

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -I. mxu_pkg.sv mxu_math_pkg.sv mxu_seq_loop.sv mxu_seq_hazard.sv mxu_seq.sv mxu_fwd_sel.sv mxu_seq_hazard_fv.sv --top mxu_seq_hazard_fv
prep -top mxu_seq_hazard_fv

[files]
../rtl/pkg/mxu_pkg.sv
../rtl/math/mxu_math_pkg.sv
../rtl/common/mxu_assert.svh
../rtl/seq/mxu_seq_loop.sv
../rtl/seq/mxu_seq_hazard.sv
../rtl/seq/mxu_seq.sv
../rtl/math/mxu_fwd_sel.sv
mxu_seq_hazard_fv.sv
