`include "mxu_assert.svh"

module mxu_dma_rd
  import mxu_pkg::*;
  import mxu_dma_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input  logic       push_i,
  input  dma_burst_t burst_i,
  output logic       full_o,
  output logic       empty_o,

  output logic                  arvalid_o,
  output logic [AXI_ADDR_W-1:0] araddr_o,
  output logic [           7:0] arlen_o,
  input  logic                  arready_i,
  input  logic [AXI_DATA_W-1:0] rdata_i,
  input  logic [           1:0] rresp_i,
  input  logic                  rlast_i,
  input  logic                  rvalid_i,
  output logic                  rready_o,

  output logic     [DMA_GRANULES-1:0] spad_valid_o,
  output gaddr_t   [DMA_GRANULES-1:0] spad_addr_o,
  output granule_t [DMA_GRANULES-1:0] spad_wdata_o,
  input  logic     [DMA_GRANULES-1:0] spad_gnt_i,

  output dma_cmd_evt_t done_o,
  output dma_fail_t    fail_o,

  output logic [DMA_GRANULES-1:0] moved_o
);

  localparam int unsigned PTR_W = DMA_RING_IDX_W + 1;
  localparam int unsigned BUF_DEPTH = 4;
  localparam int unsigned BUF_IDX_W = $clog2(BUF_DEPTH);
  localparam int unsigned BUF_PTR_W = BUF_IDX_W + 1;

  // burst ring
  dma_burst_t             ring_q     [DMA_RING_DEPTH];
  logic       [PTR_W-1:0] push_ptr_q;
  logic       [PTR_W-1:0] ar_ptr_q;
  logic       [PTR_W-1:0] r_ptr_q;

  assign empty_o = (push_ptr_q == r_ptr_q);
  assign full_o  = (push_ptr_q == {~r_ptr_q[PTR_W-1], r_ptr_q[PTR_W-2:0]});

  always_ff @(posedge clk_i) begin
    if (push_i) begin
      ring_q[push_ptr_q[PTR_W-2:0]] <= burst_i;
    end
  end

  // ar channel
  logic                       ar_load;
  logic                       arvalid_q;
  logic [DMA_BEAT_ADDR_W-1:0] ar_beat_addr_q;
  logic                       ar_skip_lo_q;
  logic [      DMA_LEN_W-1:0] ar_len_q;
  logic [ DMA_RING_IDX_W-1:0] ar_idx;

  assign ar_idx  = ar_ptr_q[PTR_W-2:0];
  assign ar_load = (!arvalid_q || arready_i) && (ar_ptr_q != push_ptr_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arvalid_q      <= 1'b0;
      ar_beat_addr_q <= '0;
      ar_skip_lo_q   <= 1'b0;
      ar_len_q       <= '0;
    end else if (ar_load) begin
      arvalid_q      <= 1'b1;
      ar_beat_addr_q <= ring_q[ar_idx].beat_addr;
      ar_skip_lo_q   <= ring_q[ar_idx].skip_lo;
      ar_len_q       <= ring_q[ar_idx].len;
    end else if (arready_i) begin
      arvalid_q <= 1'b0;
    end
  end

  assign arvalid_o = arvalid_q;
  assign araddr_o  = {ar_beat_addr_q, ar_skip_lo_q, DMA_HALF_BIT'(0)};
  assign arlen_o   = 8'(ar_len_q);

  // r beats
  dma_burst_t                 r_burst;
  logic                       r_accept;
  logic       [DMA_LEN_W-1:0] r_beat_q;
  logic                       r_first;
  logic                       r_last;
  logic                       rready_q;
  dma_beat_t                  r_beat;

  assign r_burst  = ring_q[r_ptr_q[PTR_W-2:0]];
  assign r_accept = rvalid_i && rready_q;
  assign r_first  = (r_beat_q == '0);
  assign r_last   = (r_beat_q == r_burst.len);

  always_comb begin
    r_beat          = '0;
    r_beat.need[0]  = !(r_first && r_burst.skip_lo);
    r_beat.need[1]  = !(r_last && r_burst.skip_hi);
    r_beat.gaddr    = r_burst.gaddr + GADDR_W'({r_beat_q, 1'b0});
    r_beat.cmd      = r_burst.cmd;
    r_beat.cmd_last = r_burst.cmd_last && r_last;
  end

  assign moved_o = r_accept ? r_beat.need : '0;

  always_comb begin
    fail_o       = '0;
    fail_o.valid = r_accept && rresp_i[1];
    fail_o.cmd   = r_burst.cmd;
    fail_o.resp  = axi_resp_e'(rresp_i);
    fail_o.addr  = {r_burst.beat_addr, r_burst.skip_lo, DMA_HALF_BIT'(0)};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_ptr_q <= '0;
      ar_ptr_q   <= '0;
      r_ptr_q    <= '0;
      r_beat_q   <= '0;
    end else begin
      if (push_i) begin
        push_ptr_q <= push_ptr_q + PTR_W'(1'b1);
      end
      if (ar_load) begin
        ar_ptr_q <= ar_ptr_q + PTR_W'(1'b1);
      end
      if (r_accept) begin
        if (r_last) begin
          r_ptr_q  <= r_ptr_q + PTR_W'(1'b1);
          r_beat_q <= '0;
        end else begin
          r_beat_q <= r_beat_q + DMA_LEN_W'(1'b1);
        end
      end
    end
  end

  // r beat buffer
  dma_beat_t                    buf_beat_q     [BUF_DEPTH];
  granule_t  [DMA_GRANULES-1:0] buf_data_q     [BUF_DEPTH];
  logic      [   BUF_PTR_W-1:0] buf_wr_ptr_q;
  logic      [   BUF_PTR_W-1:0] buf_rd_ptr_q;
  logic      [   BUF_PTR_W-1:0] buf_count;
  logic      [   BUF_PTR_W-1:0] buf_count_next;
  logic                         buf_pop;

  assign buf_count      = buf_wr_ptr_q - buf_rd_ptr_q;
  assign buf_count_next = buf_count + BUF_PTR_W'(r_accept) - BUF_PTR_W'(buf_pop);

  always_ff @(posedge clk_i) begin
    if (r_accept) begin
      buf_beat_q[buf_wr_ptr_q[BUF_IDX_W-1:0]] <= r_beat;
      for (int unsigned s = 0; s < DMA_GRANULES; s++) begin
        buf_data_q[buf_wr_ptr_q[BUF_IDX_W-1:0]][s] <= rdata_i[s*GRANULE_W+:GRANULE_W];
      end
    end
  end

  // rready is a flop, raised while the buffer will have room in the next cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buf_wr_ptr_q <= '0;
      buf_rd_ptr_q <= '0;
      rready_q     <= 1'b0;
    end else begin
      if (r_accept) begin
        buf_wr_ptr_q <= buf_wr_ptr_q + BUF_PTR_W'(1'b1);
      end
      if (buf_pop) begin
        buf_rd_ptr_q <= buf_rd_ptr_q + BUF_PTR_W'(1'b1);
      end
      rready_q <= (buf_count_next < BUF_PTR_W'(BUF_DEPTH));
    end
  end

  assign rready_o = rready_q;

  // scratchpad write stage
  logic         [DMA_GRANULES-1:0] stage_pending_q;
  gaddr_t                          stage_gaddr_lo_q;
  gaddr_t                          stage_gaddr_hi_q;
  granule_t     [DMA_GRANULES-1:0] stage_data_q;
  dma_cmd_idx_t                    stage_cmd_q;
  logic                            stage_last_q;
  logic                            stage_clear;
  dma_beat_t                       buf_head;

  assign buf_head    = buf_beat_q[buf_rd_ptr_q[BUF_IDX_W-1:0]];
  assign stage_clear = ((stage_pending_q & ~spad_gnt_i) == '0);
  assign buf_pop     = stage_clear && (buf_count != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_pending_q <= '0;
      stage_cmd_q     <= '0;
      stage_last_q    <= 1'b0;
    end else if (buf_pop) begin
      stage_pending_q <= buf_head.need;
      stage_cmd_q     <= buf_head.cmd;
      stage_last_q    <= buf_head.cmd_last;
    end else begin
      stage_pending_q <= stage_pending_q & ~spad_gnt_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (buf_pop) begin
      stage_gaddr_lo_q <= buf_head.gaddr;
      stage_gaddr_hi_q <= buf_head.gaddr + GADDR_W'(1'b1);
      stage_data_q     <= buf_data_q[buf_rd_ptr_q[BUF_IDX_W-1:0]];
    end
  end

  assign spad_valid_o = stage_pending_q;
  assign spad_addr_o  = {stage_gaddr_hi_q, stage_gaddr_lo_q};
  assign spad_wdata_o = stage_data_q;

  // load completion
  assign done_o.valid = (stage_pending_q != '0) && stage_clear && stage_last_q;
  assign done_o.cmd   = stage_cmd_q;

  // ring and beat rules
  logic [PTR_W-1:0] issued;

  assign issued = ar_ptr_q - r_ptr_q - PTR_W'(arvalid_q);

  `MXU_ASSERT(dma_rd_push_room, push_i |-> !full_o)
  `MXU_ASSERT(dma_rd_r_expected, r_accept |-> (issued != '0))
  `MXU_ASSERT(dma_rd_rlast, r_accept |-> (rlast_i == r_last))
  `MXU_ASSERT(dma_rd_buf_room, r_accept |-> (buf_count < BUF_PTR_W'(BUF_DEPTH)))
  `MXU_ASSERT(dma_rd_beat_moves, r_accept |-> (r_beat.need != '0))
  `MXU_ASSERT(
      dma_rd_ptr_order,
      ((push_ptr_q - ar_ptr_q) <= (push_ptr_q - r_ptr_q)) && ((push_ptr_q - r_ptr_q) <= PTR_W'(DMA_RING_DEPTH)))
  `MXU_ASSERT_KNOWN(dma_rd_r_known, rvalid_i)
  `MXU_ASSERT(dma_rd_rresp_known, rvalid_i |-> !$isunknown({rresp_i, rlast_i}))

endmodule
