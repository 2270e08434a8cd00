+incdir+rtl/common
-f rtl/math/math.f
rtl/common/mxu_ram_1rw.sv
rtl/common/mxu_ram_1r1w.sv
rtl/common/mxu_rst_sync.sv
rtl/common/mxu_sr_gen.sv
-f rtl/csr/csr.f
-f rtl/cmd/cmd.f
-f rtl/dma/dma.f
-f rtl/spad/spad.f
-f rtl/unpack/unpack.f
-f rtl/srcrf/srcrf.f
-f rtl/seq/seq.f
-f rtl/acc/acc.f
-f rtl/pack/pack.f
rtl/top/mxu_top.sv
