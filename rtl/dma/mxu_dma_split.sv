`include "mxu_assert.svh"

module mxu_dma_split
  import mxu_pkg::*;
  import mxu_dma_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // the head and the reserved words are kept by the tracker or ignored
  // verilator lint_off UNUSEDSIGNAL
  input  dma_cmd_t     cmd_i,
  // verilator lint_on UNUSEDSIGNAL
  input  logic         start_i,
  input  dma_cmd_idx_t cmd_idx_i,
  output logic         idle_o,

  input  logic       full_i,
  output logic       push_o,
  output dma_burst_t burst_o
);

  // command state
  logic active_d, active_q;
  logic primed_d, primed_q;
  dma_cmd_idx_t cmd_idx_q;
  logic [DMA_ROWS_W-1:0] rows_d, rows_q;
  logic   [ DMA_ROW_BYTES_W-1:0] row_bytes_q;
  logic   [DMA_AXI_STRIDE_W-1:0] axi_stride_q;
  gaddr_t                        spad_stride_q;

  // row position
  logic [AXI_ADDR_W-1:0] addr_d, addr_q;
  logic [DMA_ROW_BYTES_W-1:0] left_d, left_q;
  gaddr_t gaddr_d, gaddr_q;
  logic [AXI_ADDR_W-1:0] next_addr_d, next_addr_q;
  gaddr_t next_gaddr_d, next_gaddr_q;

  // burst size
  localparam int unsigned BURST_OFFSET_W = DMA_BURST_BYTES_W - 1;

  logic                         half;
  logic                         last_burst_of_page;
  logic [   BURST_OFFSET_W-1:0] burst_offset;
  logic [DMA_BURST_BYTES_W-1:0] room;
  logic [DMA_BURST_BYTES_W-1:0] bytes;
  logic [DMA_BURST_BYTES_W-1:0] span;
  logic                         row_end;
  logic                         cmd_end;
  logic                         emit;

  // within the last 512 bytes of a page the page end is nearer than 16 beats
  assign half = addr_q[DMA_HALF_BIT];
  assign last_burst_of_page = (addr_q[DMA_PAGE_W-1:BURST_OFFSET_W] == '1);
  assign burst_offset       = last_burst_of_page ? addr_q[BURST_OFFSET_W-1:0]
                                                 : BURST_OFFSET_W'({half, DMA_HALF_BIT'(0)});
  assign room = DMA_BURST_BYTES_W'(DMA_BURST_BYTES) - {1'b0, burst_offset};
  assign row_end = (left_q <= DMA_ROW_BYTES_W'(room));
  assign bytes = row_end ? DMA_BURST_BYTES_W'(left_q) : room;
  assign span = bytes + (half ? DMA_BURST_BYTES_W'(GRANULE_BYTES) : '0);
  assign cmd_end = row_end && (rows_q == DMA_ROWS_W'(1'b1));

  // bursts never cross a page, so the page number is incremented in parallel with the burst
  // size
  logic [             DMA_PAGE_W:0] page_sum;
  logic [AXI_ADDR_W-DMA_PAGE_W-1:0] page_next;

  assign page_sum  = {1'b0, addr_q[DMA_PAGE_W-1:0]} + (DMA_PAGE_W + 1)'(bytes);
  assign page_next = addr_q[AXI_ADDR_W-1:DMA_PAGE_W] + (AXI_ADDR_W - DMA_PAGE_W)'(1'b1);

  always_comb begin
    burst_o           = '0;
    burst_o.beat_addr = addr_q[AXI_ADDR_W-1:DMA_BEAT_OFFSET_W];
    burst_o.len       = DMA_LEN_W'((span - DMA_BURST_BYTES_W'(1'b1)) >> DMA_BEAT_OFFSET_W);
    burst_o.skip_lo   = half;
    burst_o.skip_hi   = half ^ bytes[DMA_HALF_BIT];
    burst_o.gaddr     = gaddr_q - GADDR_W'(half);
    burst_o.cmd       = cmd_idx_q;
    burst_o.cmd_last  = cmd_end;
  end

  assign emit   = primed_q && !full_i;
  assign push_o = emit;
  assign idle_o = !active_q;

  // burst, row and command steps
  always_comb begin
    active_d     = active_q;
    primed_d     = primed_q;
    rows_d       = rows_q;
    addr_d       = addr_q;
    left_d       = left_q;
    gaddr_d      = gaddr_q;
    next_addr_d  = next_addr_q;
    next_gaddr_d = next_gaddr_q;

    if (start_i) begin
      active_d     = 1'b1;
      primed_d     = 1'b0;
      rows_d       = cmd_i.rows;
      addr_d       = cmd_i.axi_addr;
      left_d       = cmd_i.row_bytes;
      gaddr_d      = cmd_i.spad_addr[SPAD_ADDR_W-1:DMA_HALF_BIT];
      next_addr_d  = cmd_i.axi_addr;
      next_gaddr_d = cmd_i.spad_addr[SPAD_ADDR_W-1:DMA_HALF_BIT];
    end else if (active_q && !primed_q) begin
      primed_d     = 1'b1;
      next_addr_d  = next_addr_q + AXI_ADDR_W'(axi_stride_q);
      next_gaddr_d = next_gaddr_q + spad_stride_q;
    end else if (emit) begin
      if (cmd_end) begin
        active_d = 1'b0;
        primed_d = 1'b0;
      end else if (row_end) begin
        rows_d       = rows_q - DMA_ROWS_W'(1'b1);
        addr_d       = next_addr_q;
        left_d       = row_bytes_q;
        gaddr_d      = next_gaddr_q;
        next_addr_d  = next_addr_q + AXI_ADDR_W'(axi_stride_q);
        next_gaddr_d = next_gaddr_q + spad_stride_q;
      end else begin
        addr_d = {
          page_sum[DMA_PAGE_W] ? page_next : addr_q[AXI_ADDR_W-1:DMA_PAGE_W],
          page_sum[DMA_PAGE_W-1:0]
        };
        left_d = left_q - DMA_ROW_BYTES_W'(bytes);
        gaddr_d = gaddr_q + GADDR_W'(bytes[DMA_BURST_BYTES_W-1:DMA_HALF_BIT]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q      <= 1'b0;
      primed_q      <= 1'b0;
      cmd_idx_q     <= '0;
      row_bytes_q   <= '0;
      axi_stride_q  <= '0;
      spad_stride_q <= '0;
      rows_q        <= '0;
      addr_q        <= '0;
      left_q        <= '0;
      gaddr_q       <= '0;
      next_addr_q   <= '0;
      next_gaddr_q  <= '0;
    end else begin
      if (start_i) begin
        cmd_idx_q     <= cmd_idx_i;
        row_bytes_q   <= cmd_i.row_bytes;
        axi_stride_q  <= cmd_i.axi_stride;
        spad_stride_q <= cmd_i.spad_stride[SPAD_ADDR_W-1:DMA_HALF_BIT];
      end
      active_q     <= active_d;
      primed_q     <= primed_d;
      rows_q       <= rows_d;
      addr_q       <= addr_d;
      left_q       <= left_d;
      gaddr_q      <= gaddr_d;
      next_addr_q  <= next_addr_d;
      next_gaddr_q <= next_gaddr_d;
    end
  end

  `MXU_ASSERT(dma_split_start_idle, start_i |-> !active_q)
  `MXU_ASSERT(dma_split_primed_active, primed_q |-> active_q)
  `MXU_ASSERT(
      dma_split_cmd_sizes,
      start_i |-> ((cmd_i.rows != '0) && (cmd_i.row_bytes != '0) && (cmd_i.row_bytes[DMA_HALF_BIT-1:0] == '0) && (cmd_i.axi_addr[DMA_HALF_BIT-1:0] == '0) && (cmd_i.axi_stride[DMA_HALF_BIT-1:0] == '0)))
  `MXU_ASSERT(dma_split_burst_size,
              primed_q |-> ((bytes != '0) && (bytes <= DMA_BURST_BYTES_W'(DMA_BURST_BYTES))))
  `MXU_ASSERT(
      dma_split_in_page,
      primed_q |-> ((DMA_PAGE_W + 1)'(addr_q[DMA_PAGE_W-1:0]) + (DMA_PAGE_W + 1)'(bytes) <= (DMA_PAGE_W + 1)'(DMA_PAGE_BYTES)))

endmodule
