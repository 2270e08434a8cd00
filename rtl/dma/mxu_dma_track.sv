`include "mxu_assert.svh"

module mxu_dma_track
  import mxu_pkg::*;
  import mxu_dma_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input  logic         start_i,
  // opcode, wait and spec fields play no part in the completion
  // verilator lint_off UNUSEDSIGNAL
  input  cmd_head_t    head_i,
  // verilator lint_on UNUSEDSIGNAL
  output dma_cmd_idx_t idx_o,
  output logic         room_o,
  output logic         busy_o,

  input dma_cmd_evt_t rd_done_i,
  input dma_cmd_evt_t wr_done_i,
  input dma_fail_t    rd_fail_i,
  input dma_fail_t    wr_fail_i,

  output logic     done_valid_o,
  output done_t    done_o,
  input  logic     done_ready_i,
  output dma_err_t err_o
);

  localparam int unsigned PTR_W = DMA_CMD_IDX_W + 1;

  // command slots in start order
  logic         [     PTR_W-1:0] wr_ptr_q;
  logic         [     PTR_W-1:0] rd_ptr_q;
  logic         [     PTR_W-1:0] count;
  done_t                         entry_done_q    [DMA_CMD_SLOTS];
  logic                          entry_complete_q[DMA_CMD_SLOTS];
  axi_resp_e                     entry_resp_q    [DMA_CMD_SLOTS];
  logic         [AXI_ADDR_W-1:0] entry_addr_q    [DMA_CMD_SLOTS];
  dma_cmd_idx_t                  head_idx;
  logic                          pop;

  assign count    = wr_ptr_q - rd_ptr_q;
  assign idx_o    = wr_ptr_q[DMA_CMD_IDX_W-1:0];
  assign room_o   = (count < PTR_W'(DMA_CMD_SLOTS));
  assign busy_o   = (count != '0);
  assign head_idx = rd_ptr_q[DMA_CMD_IDX_W-1:0];
  assign pop      = done_valid_o && done_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      for (int unsigned e = 0; e < DMA_CMD_SLOTS; e++) begin
        entry_done_q[e]     <= '0;
        entry_complete_q[e] <= 1'b0;
      end
    end else begin
      if (start_i) begin
        wr_ptr_q                     <= wr_ptr_q + PTR_W'(1'b1);
        entry_done_q[idx_o]          <= '0;
        entry_done_q[idx_o].post_en  <= head_i.post_en;
        entry_done_q[idx_o].post_sem <= head_i.post_sem;
        entry_done_q[idx_o].irq      <= head_i.irq;
        entry_done_q[idx_o].tag      <= head_i.tag;
        entry_complete_q[idx_o]      <= 1'b0;
      end
      if (pop) begin
        rd_ptr_q <= rd_ptr_q + PTR_W'(1'b1);
      end
      for (int unsigned e = 0; e < DMA_CMD_SLOTS; e++) begin
        if ((rd_done_i.valid && (rd_done_i.cmd == DMA_CMD_IDX_W'(e)))
            || (wr_done_i.valid && (wr_done_i.cmd == DMA_CMD_IDX_W'(e)))) begin
          entry_complete_q[e] <= 1'b1;
        end
        if (!entry_done_q[e].error) begin
          if (rd_fail_i.valid && (rd_fail_i.cmd == DMA_CMD_IDX_W'(e))) begin
            entry_done_q[e].error <= 1'b1;
          end else if (wr_fail_i.valid && (wr_fail_i.cmd == DMA_CMD_IDX_W'(e))) begin
            entry_done_q[e].error <= 1'b1;
          end
        end
      end
    end
  end

  // first failing burst per command
  always_ff @(posedge clk_i) begin
    for (int unsigned e = 0; e < DMA_CMD_SLOTS; e++) begin
      if (!entry_done_q[e].error) begin
        if (rd_fail_i.valid && (rd_fail_i.cmd == DMA_CMD_IDX_W'(e))) begin
          entry_resp_q[e] <= rd_fail_i.resp;
          entry_addr_q[e] <= rd_fail_i.addr;
        end else if (wr_fail_i.valid && (wr_fail_i.cmd == DMA_CMD_IDX_W'(e))) begin
          entry_resp_q[e] <= wr_fail_i.resp;
          entry_addr_q[e] <= wr_fail_i.addr;
        end
      end
    end
  end

  assign done_valid_o = busy_o && entry_complete_q[head_idx];
  assign done_o       = entry_done_q[head_idx];

  // error record per command
  dma_err_t err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q <= '0;
    end else begin
      err_q.valid <= pop && entry_done_q[head_idx].error;
      if (pop && entry_done_q[head_idx].error) begin
        err_q.tag  <= entry_done_q[head_idx].tag;
        err_q.resp <= entry_resp_q[head_idx];
        err_q.addr <= entry_addr_q[head_idx];
      end
    end
  end

  assign err_o = err_q;

  // in-flight command check
  function automatic logic in_flight(logic [PTR_W-1:0] wr_ptr, logic [PTR_W-1:0] rd_ptr,
                                     dma_cmd_idx_t idx);
    dma_cmd_idx_t             offset;
    logic         [PTR_W-1:0] live;
    offset = idx - rd_ptr[DMA_CMD_IDX_W-1:0];
    live   = wr_ptr - rd_ptr;
    return ({1'b0, offset} < live);
  endfunction

`ifndef SYNTHESIS
  // each path reports only commands of its own direction
  // verilator lint_off UNUSEDSIGNAL
  dma_spec_t head_spec;  // reserved bits ignored
  // verilator lint_on UNUSEDSIGNAL
  logic      entry_store_q                       [DMA_CMD_SLOTS];

  assign head_spec = dma_spec_t'(head_i.spec);

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      entry_store_q[idx_o] <= head_spec.dir_store;
    end
  end

  `MXU_ASSERT(dma_track_rd_done_load, rd_done_i.valid |-> !entry_store_q[rd_done_i.cmd])
  `MXU_ASSERT(dma_track_rd_fail_load, rd_fail_i.valid |-> !entry_store_q[rd_fail_i.cmd])
  `MXU_ASSERT(dma_track_wr_done_store, wr_done_i.valid |-> entry_store_q[wr_done_i.cmd])
  `MXU_ASSERT(dma_track_wr_fail_store, wr_fail_i.valid |-> entry_store_q[wr_fail_i.cmd])
`endif

  `MXU_ASSERT(dma_track_start_room, start_i |-> room_o)
  `MXU_ASSERT(dma_track_rd_done_live, rd_done_i.valid |-> (in_flight(wr_ptr_q, rd_ptr_q,
                                                                     rd_done_i.cmd
                                      ) && !entry_complete_q[rd_done_i.cmd]))
  `MXU_ASSERT(dma_track_wr_done_live, wr_done_i.valid |-> (in_flight(wr_ptr_q, rd_ptr_q,
                                                                     wr_done_i.cmd
                                      ) && !entry_complete_q[wr_done_i.cmd]))
  `MXU_ASSERT(dma_track_rd_fail_live, rd_fail_i.valid |-> (in_flight(wr_ptr_q, rd_ptr_q,
                                                                     rd_fail_i.cmd
                                      ) && !entry_complete_q[rd_fail_i.cmd]))
  `MXU_ASSERT(dma_track_wr_fail_live, wr_fail_i.valid |-> (in_flight(wr_ptr_q, rd_ptr_q,
                                                                     wr_fail_i.cmd
                                      ) && !entry_complete_q[wr_fail_i.cmd]))

endmodule
