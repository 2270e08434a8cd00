`include "mxu_assert.svh"

module mxu_dma_wr
  import mxu_pkg::*;
  import mxu_dma_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input  logic       push_i,
  input  dma_burst_t burst_i,
  output logic       full_o,
  output logic       empty_o,

  output logic                  awvalid_o,
  output logic [AXI_ADDR_W-1:0] awaddr_o,
  output logic [           7:0] awlen_o,
  input  logic                  awready_i,
  output logic [AXI_DATA_W-1:0] wdata_o,
  output logic [AXI_STRB_W-1:0] wstrb_o,
  output logic                  wlast_o,
  output logic                  wvalid_o,
  input  logic                  wready_i,
  input  logic [           1:0] bresp_i,
  input  logic                  bvalid_i,
  output logic                  bready_o,

  output logic     [DMA_GRANULES-1:0] spad_valid_o,
  output gaddr_t   [DMA_GRANULES-1:0] spad_addr_o,
  input  logic     [DMA_GRANULES-1:0] spad_gnt_i,
  input  logic     [DMA_GRANULES-1:0] spad_rvalid_i,
  input  granule_t [DMA_GRANULES-1:0] spad_rdata_i,

  output dma_cmd_evt_t done_o,
  output dma_fail_t    fail_o
);

  localparam int unsigned PTR_W = DMA_RING_IDX_W + 1;
  localparam int unsigned BUF_DEPTH = 8;
  localparam int unsigned BUF_IDX_W = $clog2(BUF_DEPTH);
  localparam int unsigned BUF_PTR_W = BUF_IDX_W + 1;
  localparam int unsigned HALF_STRB_W = AXI_STRB_W / DMA_GRANULES;

  // bursts until the b response
  dma_burst_t             ring_q     [DMA_RING_DEPTH];
  logic       [PTR_W-1:0] push_ptr_q;
  logic       [PTR_W-1:0] aw_ptr_q;
  logic       [PTR_W-1:0] walk_ptr_q;
  logic       [PTR_W-1:0] b_ptr_q;

  assign empty_o = (push_ptr_q == b_ptr_q);
  assign full_o  = (push_ptr_q == {~b_ptr_q[PTR_W-1], b_ptr_q[PTR_W-2:0]});

  always_ff @(posedge clk_i) begin
    if (push_i) begin
      ring_q[push_ptr_q[PTR_W-2:0]] <= burst_i;
    end
  end

  // aw channel
  logic                       aw_load;
  logic                       awvalid_q;
  logic [DMA_BEAT_ADDR_W-1:0] aw_beat_addr_q;
  logic                       aw_skip_lo_q;
  logic [      DMA_LEN_W-1:0] aw_len_q;
  logic [ DMA_RING_IDX_W-1:0] aw_idx;

  assign aw_idx  = aw_ptr_q[PTR_W-2:0];
  assign aw_load = (!awvalid_q || awready_i) && (aw_ptr_q != push_ptr_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      awvalid_q      <= 1'b0;
      aw_beat_addr_q <= '0;
      aw_skip_lo_q   <= 1'b0;
      aw_len_q       <= '0;
    end else if (aw_load) begin
      awvalid_q      <= 1'b1;
      aw_beat_addr_q <= ring_q[aw_idx].beat_addr;
      aw_skip_lo_q   <= ring_q[aw_idx].skip_lo;
      aw_len_q       <= ring_q[aw_idx].len;
    end else if (awready_i) begin
      awvalid_q <= 1'b0;
    end
  end

  assign awvalid_o = awvalid_q;
  assign awaddr_o  = {aw_beat_addr_q, aw_skip_lo_q, DMA_HALF_BIT'(0)};
  assign awlen_o   = 8'(aw_len_q);

  // beat walk
  logic   [DMA_RING_IDX_W-1:0] walk_idx;
  logic                        walk_valid;
  logic   [     DMA_LEN_W-1:0] walk_beat_q;
  logic                        walk_first;
  logic                        walk_last;
  logic   [  DMA_GRANULES-1:0] walk_need;
  gaddr_t                      walk_gaddr;
  logic                        walk_take;

  assign walk_idx     = walk_ptr_q[PTR_W-2:0];
  assign walk_valid   = (walk_ptr_q != push_ptr_q);
  assign walk_first   = (walk_beat_q == '0);
  assign walk_last    = (walk_beat_q == ring_q[walk_idx].len);

  assign walk_need[0] = !(walk_first && ring_q[walk_idx].skip_lo);
  assign walk_need[1] = !(walk_last && ring_q[walk_idx].skip_hi);
  assign walk_gaddr   = ring_q[walk_idx].gaddr + GADDR_W'({walk_beat_q, 1'b0});

  // w data buffer
  logic     [DMA_GRANULES-1:0] buf_need_q      [BUF_DEPTH];
  logic     [DMA_GRANULES-1:0] buf_fill_q      [BUF_DEPTH];
  logic                        buf_last_q      [BUF_DEPTH];
  granule_t [DMA_GRANULES-1:0] buf_data_q      [BUF_DEPTH];
  logic     [   BUF_PTR_W-1:0] buf_alloc_ptr_q;
  logic     [   BUF_PTR_W-1:0] buf_head_ptr_q;
  logic     [   BUF_PTR_W-1:0] buf_count;
  logic     [   BUF_IDX_W-1:0] buf_alloc_idx;
  logic     [   BUF_IDX_W-1:0] buf_head_idx;
  logic                        buf_head_ready;

  assign buf_count     = buf_alloc_ptr_q - buf_head_ptr_q;
  assign buf_alloc_idx = buf_alloc_ptr_q[BUF_IDX_W-1:0];
  assign buf_head_idx  = buf_head_ptr_q[BUF_IDX_W-1:0];

  // scratchpad read stage
  logic   [DMA_GRANULES-1:0] stage_pending_q;
  gaddr_t                    stage_gaddr_lo_q;
  gaddr_t                    stage_gaddr_hi_q;
  logic   [   BUF_IDX_W-1:0] stage_idx_q;
  logic                      stage_clear;

  assign stage_clear = ((stage_pending_q & ~spad_gnt_i) == '0);
  assign walk_take   = stage_clear && walk_valid && (buf_count < BUF_PTR_W'(BUF_DEPTH));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_pending_q  <= '0;
      stage_gaddr_lo_q <= '0;
      stage_gaddr_hi_q <= '0;
      stage_idx_q      <= '0;
    end else if (walk_take) begin
      stage_pending_q  <= walk_need;
      stage_gaddr_lo_q <= walk_gaddr;
      stage_gaddr_hi_q <= walk_gaddr + GADDR_W'(1'b1);
      stage_idx_q      <= buf_alloc_idx;
    end else begin
      stage_pending_q <= stage_pending_q & ~spad_gnt_i;
    end
  end

  assign spad_valid_o = stage_pending_q;
  assign spad_addr_o  = {stage_gaddr_hi_q, stage_gaddr_lo_q};

  // granted read tracking
  logic [SPAD_RD_LATENCY-1:0][DMA_GRANULES-1:0] return_mask_q;
  logic [SPAD_RD_LATENCY-1:0][   BUF_IDX_W-1:0] return_idx_q;
  logic [      BUF_IDX_W-1:0]                   return_idx;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      return_mask_q <= '0;
      return_idx_q  <= '0;
    end else begin
      return_mask_q[0] <= stage_pending_q & spad_gnt_i;
      return_idx_q[0]  <= stage_idx_q;
      for (int unsigned k = 1; k < SPAD_RD_LATENCY; k++) begin
        return_mask_q[k] <= return_mask_q[k-1];
        return_idx_q[k]  <= return_idx_q[k-1];
      end
    end
  end

  assign return_idx = return_idx_q[SPAD_RD_LATENCY-1];

  // w channel
  logic                  w_load;
  logic                  wvalid_q;
  logic [AXI_DATA_W-1:0] wdata_q;
  logic [AXI_STRB_W-1:0] wstrb_q;
  logic                  wlast_q;

  assign buf_head_ready = (buf_count != '0)
                        && ((buf_fill_q[buf_head_idx] & buf_need_q[buf_head_idx])
                            == buf_need_q[buf_head_idx]);
  assign w_load = (!wvalid_q || wready_i) && buf_head_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buf_alloc_ptr_q <= '0;
      buf_head_ptr_q  <= '0;
      walk_ptr_q      <= '0;
      walk_beat_q     <= '0;
      for (int unsigned e = 0; e < BUF_DEPTH; e++) begin
        buf_need_q[e] <= '0;
        buf_fill_q[e] <= '0;
        buf_last_q[e] <= 1'b0;
      end
    end else begin
      for (int unsigned s = 0; s < DMA_GRANULES; s++) begin
        if (spad_rvalid_i[s]) begin
          buf_fill_q[return_idx][s] <= 1'b1;
        end
      end
      if (walk_take) begin
        buf_alloc_ptr_q           <= buf_alloc_ptr_q + BUF_PTR_W'(1'b1);
        buf_need_q[buf_alloc_idx] <= walk_need;
        buf_fill_q[buf_alloc_idx] <= '0;
        buf_last_q[buf_alloc_idx] <= walk_last;
        if (walk_last) begin
          walk_ptr_q  <= walk_ptr_q + PTR_W'(1'b1);
          walk_beat_q <= '0;
        end else begin
          walk_beat_q <= walk_beat_q + DMA_LEN_W'(1'b1);
        end
      end
      if (w_load) begin
        buf_head_ptr_q <= buf_head_ptr_q + BUF_PTR_W'(1'b1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned s = 0; s < DMA_GRANULES; s++) begin
      if (spad_rvalid_i[s]) begin
        buf_data_q[return_idx][s] <= spad_rdata_i[s];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wvalid_q <= 1'b0;
      wdata_q  <= '0;
      wstrb_q  <= '0;
      wlast_q  <= 1'b0;
    end else if (w_load) begin
      wvalid_q <= 1'b1;
      wlast_q  <= buf_last_q[buf_head_idx];
      for (int unsigned s = 0; s < DMA_GRANULES; s++) begin
        wdata_q[s*GRANULE_W+:GRANULE_W]     <= buf_need_q[buf_head_idx][s]
                                               ? buf_data_q[buf_head_idx][s] : '0;
        wstrb_q[s*HALF_STRB_W+:HALF_STRB_W] <= {HALF_STRB_W{buf_need_q[buf_head_idx][s]}};
      end
    end else if (wready_i) begin
      wvalid_q <= 1'b0;
    end
  end

  assign wvalid_o = wvalid_q;
  assign wdata_o  = wdata_q;
  assign wstrb_o  = wstrb_q;
  assign wlast_o  = wlast_q;

  // b responses
  logic                      bready_q;
  logic                      b_accept;
  logic [DMA_RING_IDX_W-1:0] b_idx;

  assign b_idx    = b_ptr_q[PTR_W-2:0];
  assign b_accept = bvalid_i && bready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bready_q   <= 1'b0;
      push_ptr_q <= '0;
      aw_ptr_q   <= '0;
      b_ptr_q    <= '0;
    end else begin
      bready_q <= 1'b1;
      if (push_i) begin
        push_ptr_q <= push_ptr_q + PTR_W'(1'b1);
      end
      if (aw_load) begin
        aw_ptr_q <= aw_ptr_q + PTR_W'(1'b1);
      end
      if (b_accept) begin
        b_ptr_q <= b_ptr_q + PTR_W'(1'b1);
      end
    end
  end

  assign bready_o = bready_q;

  always_comb begin
    done_o       = '0;
    done_o.valid = b_accept && ring_q[b_idx].cmd_last;
    done_o.cmd   = ring_q[b_idx].cmd;
    fail_o       = '0;
    fail_o.valid = b_accept && bresp_i[1];
    fail_o.cmd   = ring_q[b_idx].cmd;
    fail_o.resp  = axi_resp_e'(bresp_i);
    fail_o.addr  = {ring_q[b_idx].beat_addr, ring_q[b_idx].skip_lo, DMA_HALF_BIT'(0)};
  end

  // ring, buffer and response rules
  logic [PTR_W-1:0] aw_issued;

  assign aw_issued = aw_ptr_q - b_ptr_q - PTR_W'(awvalid_q);

  `MXU_ASSERT(dma_wr_push_room, push_i |-> !full_o)
  `MXU_ASSERT(dma_wr_b_expected, b_accept |-> (aw_issued != '0))
  `MXU_ASSERT(dma_wr_b_after_data, b_accept |-> (walk_ptr_q != b_ptr_q))
  `MXU_ASSERT(dma_wr_rvalid_expected, spad_rvalid_i == return_mask_q[SPAD_RD_LATENCY-1])
  `MXU_ASSERT(dma_wr_beat_moves, walk_take |-> (walk_need != '0))
  `MXU_ASSERT(dma_wr_empty_buffer, empty_o |-> ((buf_count == '0) && (stage_pending_q == '0)))
  `MXU_ASSERT(
      dma_wr_ptr_order,
      ((push_ptr_q - aw_ptr_q) <= (push_ptr_q - b_ptr_q)) && ((push_ptr_q - walk_ptr_q) <= (push_ptr_q - b_ptr_q)) && ((push_ptr_q - b_ptr_q) <= PTR_W'(DMA_RING_DEPTH)))
  `MXU_ASSERT_KNOWN(dma_wr_b_known, bvalid_i)
  `MXU_ASSERT(dma_wr_bresp_known, bvalid_i |-> !$isunknown(bresp_i))

`ifndef SYNTHESIS
  // wlast against the burst lengths in the ring
  logic [    PTR_W-1:0] check_w_ptr_q;
  logic [DMA_LEN_W-1:0] check_w_beat_q;
  logic                 w_accept;

  assign w_accept = wvalid_q && wready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_w_ptr_q  <= '0;
      check_w_beat_q <= '0;
    end else if (w_accept) begin
      if (wlast_q) begin
        check_w_ptr_q  <= check_w_ptr_q + PTR_W'(1'b1);
        check_w_beat_q <= '0;
      end else begin
        check_w_beat_q <= check_w_beat_q + DMA_LEN_W'(1'b1);
      end
    end
  end

  `MXU_ASSERT(dma_wr_wlast_beat,
              w_accept |-> (wlast_q == (check_w_beat_q == ring_q[check_w_ptr_q[PTR_W-2:0]].len)))
  `MXU_ASSERT(dma_wr_w_in_ring, w_accept |-> (check_w_ptr_q != push_ptr_q))
  `MXU_ASSERT(dma_wr_b_after_wlast, b_accept |-> (check_w_ptr_q != b_ptr_q))
`endif

endmodule
