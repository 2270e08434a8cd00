[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang --no-synthesis-define -DFORMAL -I. mxu_pkg.sv mxu_srcrf_bank.sv mxu_srcrf.sv mxu_srcrf_fv.sv --top mxu_srcrf_fv
prep -flatten -top mxu_srcrf_fv

[files]
../rtl/pkg/mxu_pkg.sv
../rtl/common/mxu_assert.svh
../rtl/srcrf/mxu_srcrf_bank.sv
../rtl/srcrf/mxu_srcrf.sv
mxu_srcrf_fv.sv
