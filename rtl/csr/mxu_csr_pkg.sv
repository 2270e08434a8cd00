package mxu_csr_pkg;

  import mxu_pkg::*;

  // decoded register
  typedef enum logic [4:0] {
    REG_NONE,
    REG_ID,
    REG_CONFIG,
    REG_CTRL,
    REG_STATUS,
    REG_POOL,
    REG_QUEUE,
    REG_CMD,
    REG_DOORBELL,
    REG_PUSH_STATUS,
    REG_ILLEGAL,
    REG_SEM,
    REG_SEM_POST,
    REG_STICKY,
    REG_OVF_COUNT,
    REG_FLUSH_COUNT,
    REG_LAST_TAG,
    REG_IRQ_ENABLE,
    REG_IRQ_STATUS,
    REG_DMA_ERR_STATUS,
    REG_DMA_ERR_INFO,
    REG_DMA_ERR_ADDR_LO,
    REG_DMA_ERR_ADDR_HI,
    REG_DMA_ERR_POP,
    REG_PERF_CLEAR,
    REG_PERF
  } csr_reg_e;

  // dma error log entry
  typedef struct packed {
    logic [TAG_W-1:0]      tag;
    axi_resp_e             resp;
    logic [AXI_ADDR_W-1:0] addr;
  } csr_err_record_t;

endpackage
