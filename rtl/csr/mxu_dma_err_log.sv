`include "mxu_assert.svh"

module mxu_dma_err_log
  import mxu_pkg::*;
  import mxu_csr_pkg::*;
#(
  parameter  int unsigned DROP_W  = 16,
  localparam int unsigned COUNT_W = $clog2(DMA_ERR_LOG_DEPTH + 1)
) (
  input  logic                   clk_i,
  input  logic                   rst_ni,
  input  dma_err_t               err_i,
  input  logic                   pop_i,
  input  logic                   clear_i,
  output logic     [COUNT_W-1:0] count_o,
  output logic                   overflow_o,
  output logic     [ DROP_W-1:0] dropped_o,
  output logic                   drop_o,
  output dma_err_t               head_o
);

  localparam int unsigned PTR_W = $clog2(DMA_ERR_LOG_DEPTH);

  csr_err_record_t [DMA_ERR_LOG_DEPTH-1:0] record_q;
  logic            [            PTR_W-1:0] rd_ptr_q;
  logic            [            PTR_W-1:0] wr_ptr_q;
  logic            [          COUNT_W-1:0] count_q;
  logic                                    overflow_q;
  logic            [           DROP_W-1:0] dropped_q;

  // a pop frees its entry for a record arriving in the same cycle
  logic                                    pop;
  logic                                    push;
  logic                                    full;

  assign full   = 32'(count_q) == DMA_ERR_LOG_DEPTH;
  assign pop    = pop_i && (count_q != '0);
  assign push   = err_i.valid && (!full || pop);

  assign drop_o = err_i.valid && !push;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_ptr_q   <= '0;
      wr_ptr_q   <= '0;
      count_q    <= '0;
      overflow_q <= 1'b0;
      dropped_q  <= '0;
    end else begin
      if (pop) begin
        rd_ptr_q <= rd_ptr_q + PTR_W'(1'b1);
      end
      if (push) begin
        wr_ptr_q <= wr_ptr_q + PTR_W'(1'b1);
      end
      count_q <= count_q + COUNT_W'(push) - COUNT_W'(pop);

      if (drop_o) begin
        overflow_q <= 1'b1;
      end else if (clear_i) begin
        overflow_q <= 1'b0;
      end

      if (clear_i) begin
        dropped_q <= DROP_W'(drop_o);
      end else if (drop_o && (dropped_q != '1)) begin
        dropped_q <= dropped_q + DROP_W'(1'b1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      record_q[wr_ptr_q] <= '{tag: err_i.tag, resp: err_i.resp, addr: err_i.addr};
    end
  end

  always_comb begin
    head_o = '0;
    if (count_q != '0) begin
      head_o.valid = 1'b1;
      head_o.tag   = record_q[rd_ptr_q].tag;
      head_o.resp  = record_q[rd_ptr_q].resp;
      head_o.addr  = record_q[rd_ptr_q].addr;
    end
  end

  assign count_o    = count_q;
  assign overflow_o = overflow_q;
  assign dropped_o  = dropped_q;

`ifndef SYNTHESIS
  // disable iff reads rst_ni as a synchronous signal in the lint model only
  // verilator lint_off SYNCASYNCNET
  `MXU_ASSERT(dma_err_log_count_range, 32'(count_q) <= DMA_ERR_LOG_DEPTH)
  logic [PTR_W-1:0] ptr_distance;

  assign ptr_distance = wr_ptr_q - rd_ptr_q;

  `MXU_ASSERT(dma_err_log_ptr_distance, full || (COUNT_W'(ptr_distance) == count_q))
  `MXU_ASSERT(dma_err_log_full_wrap, full |-> (wr_ptr_q == rd_ptr_q))
  `MXU_ASSERT_KNOWN(dma_err_log_ctrl_known, {err_i.valid, pop_i, clear_i})

  // records in arrival order, oldest first
  csr_err_record_t [DMA_ERR_LOG_DEPTH-1:0] kept_q;
  logic            [          COUNT_W-1:0] kept_count_q;
  logic                                    kept_pop;
  logic                                    kept_push;
  dma_err_t                                kept_head;
  logic                                    head_kept;

  assign kept_pop = pop_i && (kept_count_q != '0);
  assign kept_push = err_i.valid && ((32'(kept_count_q) < DMA_ERR_LOG_DEPTH) || kept_pop);
  assign kept_head = '{
          valid: 1'b1,
          tag: kept_q[0].tag,
          resp: kept_q[0].resp,
          addr: kept_q[0].addr
      };
  assign head_kept = (count_o == kept_count_q) && (head_o.valid == (kept_count_q != '0))
                  && ((kept_count_q == '0) || (head_o == kept_head));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kept_count_q <= '0;
    end else begin
      kept_count_q <= kept_count_q + COUNT_W'(kept_push) - COUNT_W'(kept_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (kept_pop) begin
      for (int unsigned i = 0; i + 1 < DMA_ERR_LOG_DEPTH; i++) begin
        kept_q[i] <= kept_q[i+1];
      end
    end
    if (kept_push) begin
      kept_q[kept_count_q-COUNT_W'(kept_pop)] <= '{
          tag: err_i.tag,
          resp: err_i.resp,
          addr: err_i.addr
      };
    end
  end

  `MXU_ASSERT(dma_err_log_order, head_kept)
  `MXU_ASSERT(dma_err_log_drop_at_full, drop_o == (err_i.valid && !kept_push))
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
