rtl/pkg/mxu_pkg.sv
rtl/math/mxu_math_pkg.sv
rtl/math/mxu_lane.sv
rtl/math/mxu_combine_align.sv
rtl/math/mxu_combine_accum.sv
rtl/math/mxu_combine_round.sv
rtl/math/mxu_combine.sv
rtl/math/mxu_fwd_sel.sv
rtl/math/mxu_math_array.sv
