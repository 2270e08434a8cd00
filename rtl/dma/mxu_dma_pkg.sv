package mxu_dma_pkg;

  import mxu_pkg::*;

  localparam int unsigned DMA_CMD_SLOTS = 8;
  localparam int unsigned DMA_CMD_IDX_W = $clog2(DMA_CMD_SLOTS);
  localparam int unsigned DMA_LEN_W = $clog2(AXI_MAX_BEATS);
  localparam int unsigned DMA_BEAT_OFFSET_W = $clog2(AXI_BEAT_BYTES);
  localparam int unsigned DMA_BEAT_ADDR_W = AXI_ADDR_W - DMA_BEAT_OFFSET_W;
  localparam int unsigned DMA_RING_DEPTH = AXI_MAX_OUTSTANDING;
  localparam int unsigned DMA_RING_IDX_W = $clog2(DMA_RING_DEPTH);
  localparam int unsigned DMA_PAGE_BYTES = 4096;
  localparam int unsigned DMA_PAGE_W = $clog2(DMA_PAGE_BYTES);
  localparam int unsigned DMA_BURST_BYTES = AXI_MAX_BEATS * AXI_BEAT_BYTES;
  localparam int unsigned DMA_BURST_BYTES_W = $clog2(DMA_BURST_BYTES) + 1;
  localparam int unsigned DMA_HALF_BIT = $clog2(GRANULE_BYTES);
  localparam int unsigned DMA_ROW_BYTES_W = 16;
  localparam int unsigned DMA_ROWS_W = 16;
  localparam int unsigned DMA_AXI_STRIDE_W = 32;

  typedef logic [DMA_CMD_IDX_W-1:0] dma_cmd_idx_t;

  // gaddr is the granule of the first beat's low half, and skip_lo and skip_hi mark the
  // unused halves of the first and last beat
  typedef struct packed {
    logic [DMA_BEAT_ADDR_W-1:0] beat_addr;
    logic [DMA_LEN_W-1:0]       len;
    logic                       skip_lo;
    logic                       skip_hi;
    gaddr_t                     gaddr;
    dma_cmd_idx_t               cmd;
    logic                       cmd_last;
  } dma_burst_t;

  // scratchpad beat
  typedef struct packed {
    logic [DMA_GRANULES-1:0] need;
    gaddr_t                  gaddr;
    dma_cmd_idx_t            cmd;
    logic                    cmd_last;
  } dma_beat_t;

  typedef struct packed {
    logic         valid;
    dma_cmd_idx_t cmd;
  } dma_cmd_evt_t;

  // path error record
  typedef struct packed {
    logic                  valid;
    dma_cmd_idx_t          cmd;
    axi_resp_e             resp;
    logic [AXI_ADDR_W-1:0] addr;
  } dma_fail_t;

endpackage
