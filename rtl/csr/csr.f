rtl/csr/mxu_csr_pkg.sv
rtl/csr/mxu_dma_err_log.sv
rtl/csr/mxu_csr_perf.sv
rtl/csr/mxu_csr_regs.sv
rtl/csr/mxu_csr_status.sv
rtl/csr/mxu_csr.sv
