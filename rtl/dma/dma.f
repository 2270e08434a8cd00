rtl/dma/mxu_dma_pkg.sv
rtl/dma/mxu_dma_split.sv
rtl/dma/mxu_dma_rd.sv
rtl/dma/mxu_dma_wr.sv
rtl/dma/mxu_dma_track.sv
rtl/dma/mxu_dma.sv
