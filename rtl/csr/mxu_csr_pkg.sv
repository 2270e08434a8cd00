package mxu_csr_pkg;

  import mxu_pkg::*;

  localparam int unsigned CSR_W = 32;
  localparam int unsigned CSR_INDEX_W = 4;
  localparam int unsigned PERF_COUNTERS = 14;
  localparam int unsigned DMA_ERR_HELD_W = $clog2(DMA_ERR_LOG_DEPTH + 1);
  localparam int unsigned DMA_ERR_DROPPED_W = 16;
  localparam int unsigned REASON_W = $bits(refuse_e);
  localparam int unsigned OPCODE_W = $bits(opcode_e);
  localparam int unsigned RESP_W = $bits(axi_resp_e);

  // perf counter numbers
  localparam int unsigned PERF_CYCLES = 0;
  localparam int unsigned PERF_MATH_ACTIVE = 1;
  localparam int unsigned PERF_ISSUE = 2;
  localparam int unsigned PERF_STALL_BANK = 3;
  localparam int unsigned PERF_STALL_SEM = 4;
  localparam int unsigned PERF_STALL_HAZARD = 5;
  localparam int unsigned PERF_BUSY_DMA = 6;
  localparam int unsigned PERF_DMA_BYTES = 11;
  localparam int unsigned PERF_SPAD_CONFLICT = 12;
  localparam int unsigned PERF_EMPTY = 13;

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

  // register layouts, with the field names of sw/mxu_regs.h
  typedef struct packed {logic [CSR_W-1:0] value;} csr_id_t;

  typedef struct packed {
    logic [7:0] reserved;
    logic [7:0] axi_id_w;
    logic [7:0] spad_rows_log2;
    logic [7:0] rows;
  } csr_config_t;

  typedef struct packed {
    logic [CSR_W-3:0] reserved;
    logic             halt_on_error;
    logic             run;
  } csr_ctrl_t;

  typedef struct packed {
    logic [CSR_W-5:0] reserved;
    logic             halted;
    logic             run;
    logic             quiet;
    logic             idle;
  } csr_status_t;

  typedef struct packed {
    logic [CSR_W-CMD_COUNT_W-1:0] reserved;
    logic [CMD_COUNT_W-1:0]       free;
  } csr_pool_t;

  typedef struct packed {
    logic [CSR_W-16-CMD_COUNT_W-1:0] reserved1;
    logic [CMD_COUNT_W-1:0]          room;
    logic [16-CMD_COUNT_W-1:0]       reserved0;
    logic [CMD_COUNT_W-1:0]          count;
  } csr_queue_t;

  typedef struct packed {
    logic [CSR_W-REASON_W-1:0] reserved;
    refuse_e                   reason;
  } csr_push_status_t;

  typedef struct packed {
    logic [CSR_W-16-TAG_W-1:0] reserved2;
    logic [TAG_W-1:0]          tag;
    logic [8-OPCODE_W-1:0]     reserved1;
    opcode_e                   opcode;
    logic [8-REASON_W-1:0]     reserved0;
    refuse_e                   reason;
  } csr_illegal_t;

  typedef struct packed {
    logic [CSR_W-8-SEM_W-1:0] reserved1;
    logic [SEM_W-1:0]         max;
    logic [8-SEM_W-1:0]       reserved0;
    logic [SEM_W-1:0]         value;
  } csr_sem_t;

  typedef struct packed {
    logic [CSR_W-SEM_IDX_W-1:0] reserved;
    logic [SEM_IDX_W-1:0]       sem;
  } csr_sem_post_t;

  typedef struct packed {
    logic [CSR_W-10:0] reserved;
    logic              pack_sat;
    logic              flush;
    logic              overflow;
    logic              dma_err;
    logic              illegal;
    logic              refused;
    logic              fp8_flush;
    logic              scale_sat;
    logic              nan_inf;
  } csr_sticky_t;

  // OVF_COUNT, FLUSH_COUNT and PERF[n]
  typedef struct packed {logic [CSR_W-1:0] count;} csr_count_t;

  typedef struct packed {
    logic                   valid;
    logic [CSR_W-TAG_W-2:0] reserved;
    logic [TAG_W-1:0]       tag;
  } csr_last_tag_t;

  // IRQ_ENABLE and IRQ_STATUS
  typedef struct packed {
    logic [CSR_W-ENGINES-5:0] reserved;
    logic                     log_overflow;
    logic                     numeric;
    logic                     illegal;
    logic                     dma_err;
    logic [ENGINES-1:0]       done;
  } csr_irq_t;

  typedef struct packed {
    logic [DMA_ERR_DROPPED_W-1:0] dropped;
    logic [6:0]                   reserved1;
    logic                         overflow;
    logic [8-DMA_ERR_HELD_W-1:0]  reserved0;
    logic [DMA_ERR_HELD_W-1:0]    held;
  } csr_dma_err_status_t;

  typedef struct packed {
    logic [CSR_W-RESP_W-TAG_W-1:0] reserved;
    axi_resp_e                     resp;
    logic [TAG_W-1:0]              tag;
  } csr_dma_err_info_t;

  typedef struct packed {logic [CSR_W-1:0] addr;} csr_dma_err_addr_lo_t;

  typedef struct packed {
    logic [2*CSR_W-AXI_ADDR_W-1:0] reserved;
    logic [AXI_ADDR_W-CSR_W-1:0]   addr;
  } csr_dma_err_addr_hi_t;

  typedef struct packed {
    logic [CSR_W-3:0] reserved;
    logic             clear;
    logic             pop;
  } csr_dma_err_pop_t;

  // register writes taken by the status part
  typedef struct packed {
    logic             ctrl;
    logic             sticky;
    logic             ovf_count;
    logic             flush_count;
    logic             irq_enable;
    logic             irq_status;
    logic             dma_err_pop;
    logic             perf_clear;
    logic [CSR_W-1:0] data;
  } csr_write_t;

  // register read answered by the status part
  typedef struct packed {
    csr_reg_e               sel;
    logic [CSR_INDEX_W-1:0] index;
  } csr_read_t;

  // dma error log entry
  typedef struct packed {
    logic [TAG_W-1:0]      tag;
    axi_resp_e             resp;
    logic [AXI_ADDR_W-1:0] addr;
  } csr_err_record_t;

endpackage
