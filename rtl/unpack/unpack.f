rtl/unpack/mxu_unpack_pkg.sv
rtl/unpack/mxu_unpack_conv.sv
rtl/unpack/mxu_unpack_addr.sv
rtl/unpack/mxu_unpacker.sv
rtl/unpack/mxu_unpack.sv
