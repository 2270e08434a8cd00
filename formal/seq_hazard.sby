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
read_slang --no-synthesis-define -DFORMAL -I. mxu_pkg.sv mxu_math_pkg.sv mxu_seq_loop.sv mxu_seq_hazard.sv mxu_seq.sv math/mxu_fwd_sel.sv mxu_seq_hazard_fv.sv --top mxu_seq_hazard_fv
prep -top mxu_seq_hazard_fv

[files]
../rtl/pkg/mxu_pkg.sv
../rtl/math/mxu_math_pkg.sv
../rtl/seq/mxu_seq_loop.sv
../rtl/seq/mxu_seq_hazard.sv
../rtl/seq/mxu_seq.sv
../rtl/common/mxu_assert.svh
# the forwarding selection's checks use |-> and $onehot0, which read_slang does not read,
# so its folder holds empty assertion macros
math/mxu_fwd_sel.sv ../rtl/math/mxu_fwd_sel.sv
mxu_seq_hazard_fv.sv

[file math/mxu_assert.svh]
`ifndef MXU_ASSERT_SVH
`define MXU_ASSERT_SVH
`define MXU_ASSERT(name, prop)
`define MXU_ASSUME(name, prop)
`define MXU_COVER(name, prop)
`define MXU_ASSERT_KNOWN(name, sig)
`define MXU_ASSERT_RST(name, reset_n, prop)
`endif
