rtl/pack/mxu_pack_pkg.sv
rtl/pack/mxu_pack_ctrl.sv
rtl/pack/mxu_pack_ring.sv
rtl/pack/mxu_pack_conv.sv
rtl/pack/mxu_pack_wq.sv
rtl/pack/mxu_pack.sv
