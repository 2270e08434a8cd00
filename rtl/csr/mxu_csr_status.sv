`include "mxu_assert.svh"

module mxu_csr_status
  import mxu_pkg::*;
  import mxu_csr_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // register file
  input  csr_write_t             write_i,
  // verilator lint_off UNUSEDSIGNAL
  // the illegal-command record keeps only the opcode and tag of the head
  input  cmd_head_t              staged_head_i,
  // verilator lint_on UNUSEDSIGNAL
  input  csr_read_t              read_i,
  output logic       [CSR_W-1:0] rdata_o,
  output logic                   run_o,
  output logic                   irq_o,

  // command path
  input logic                  push_refused_i,
  input refuse_e               push_reason_i,
  input logic                  queues_empty_i,
  input logic    [ENGINES-1:0] done_valid_i,
  input done_t   [ENGINES-1:0] done_i,
  input logic    [ENGINES-1:0] engine_busy_i,
  // verilator lint_off UNUSEDSIGNAL
  // only the math engine's semaphore stall is counted
  input logic    [ENGINES-1:0] sem_wait_i,
  // verilator lint_on UNUSEDSIGNAL

  // engine events
  input logic                                               axi_idle_i,
  input unpack_evt_t [               1:0]                   unpack_evt_i,
  input logic        [RESULT_COUNT_W-1:0]                   ovf_count_i,
  input logic        [RESULT_COUNT_W-1:0]                   flush_count_i,
  input logic                                               pack_sat_i,
  input dma_err_t                                           dma_err_i,
  input logic        [               1:0][DMA_GRANULES-1:0] dma_moved_i,
  input math_perf_t                                         math_perf_i,
  input logic                                               spad_conflict_i
);

  localparam int unsigned PERF_INC_W = 7;
  localparam int unsigned LOG_COUNT_W = $clog2(DMA_ERR_LOG_DEPTH + 1);

  // register writes
  // verilator lint_off UNUSEDSIGNAL
  // reserved bits of the write data are ignored
  csr_ctrl_t        ctrl_write;
  csr_sticky_t      sticky_write;
  csr_irq_t         irq_write;
  csr_dma_err_pop_t pop_write;
  // verilator lint_on UNUSEDSIGNAL

  assign ctrl_write   = write_i.data;
  assign sticky_write = write_i.data;
  assign irq_write    = write_i.data;
  assign pop_write    = write_i.data;

  // command events
  logic        illegal_event;
  logic        refused_event;
  logic        dma_err_event;
  logic        log_drop;
  csr_sticky_t sticky_set;
  logic        numeric_event;
  logic        halt_event;

  assign illegal_event = push_refused_i
                      && (push_reason_i inside {REFUSE_OPCODE, REFUSE_FORMAT, REFUSE_COUNT,
                                                REFUSE_ALIGN});
  assign refused_event = push_refused_i && (push_reason_i inside {REFUSE_FULL, REFUSE_LIST_FULL});
  assign dma_err_event = dma_err_i.valid;

  always_comb begin
    sticky_set           = '0;
    sticky_set.nan_inf   = unpack_evt_i[0].nan_inf || unpack_evt_i[1].nan_inf;
    sticky_set.scale_sat = unpack_evt_i[0].scale_sat || unpack_evt_i[1].scale_sat;
    sticky_set.fp8_flush = unpack_evt_i[0].fp8_flush || unpack_evt_i[1].fp8_flush;
    sticky_set.refused   = refused_event;
    sticky_set.illegal   = illegal_event;
    sticky_set.dma_err   = dma_err_event;
    sticky_set.overflow  = ovf_count_i != '0;
    sticky_set.flush     = flush_count_i != '0;
    sticky_set.pack_sat  = pack_sat_i;
  end

  assign numeric_event = sticky_set.nan_inf || sticky_set.scale_sat || sticky_set.fp8_flush
                      || sticky_set.overflow || sticky_set.flush || sticky_set.pack_sat;

  // control, status and sticky state
  logic         run_q;
  logic         halt_on_error_q;
  logic         halted_q;
  csr_sticky_t  sticky_q;
  csr_sticky_t  sticky_clear;
  csr_sticky_t  sticky_d;
  refuse_e      push_reason_q;
  csr_illegal_t illegal_q;
  csr_illegal_t illegal_d;
  csr_irq_t     irq_enable_q;
  csr_irq_t     irq_enable_d;
  csr_irq_t     irq_status_q;
  csr_irq_t     irq_status_clear;
  csr_irq_t     irq_status_d;
  csr_irq_t     irq_set;
  logic         irq_q;
  logic         run;

  assign halt_event = halt_on_error_q && (illegal_event || dma_err_event);

  always_comb begin
    irq_set = '0;
    for (int unsigned l = 0; l < ENGINES; l++) begin
      irq_set.done[l] = done_valid_i[l] && done_i[l].irq;
    end
    irq_set.dma_err      = dma_err_event;
    irq_set.illegal      = illegal_event;
    irq_set.numeric      = numeric_event;
    irq_set.log_overflow = log_drop;
  end

  assign sticky_clear     = write_i.sticky ? sticky_write : '0;
  assign irq_status_clear = write_i.irq_status ? irq_write : '0;

  // reserved bits stay 0 without a register
  always_comb begin
    sticky_d              = (sticky_q & ~sticky_clear) | sticky_set;
    sticky_d.reserved     = '0;
    irq_status_d          = (irq_status_q & ~irq_status_clear) | irq_set;
    irq_status_d.reserved = '0;

    illegal_d             = illegal_q;
    if (illegal_event && !sticky_q.illegal) begin
      illegal_d.reason = push_reason_i;
      illegal_d.opcode = staged_head_i.opcode;
      illegal_d.tag    = staged_head_i.tag;
    end
    illegal_d.reserved0   = '0;
    illegal_d.reserved1   = '0;
    illegal_d.reserved2   = '0;

    irq_enable_d          = write_i.irq_enable ? irq_write : irq_enable_q;
    irq_enable_d.reserved = '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q           <= 1'b0;
      halt_on_error_q <= 1'b0;
      halted_q        <= 1'b0;
      sticky_q        <= '0;
      push_reason_q   <= REFUSE_NONE;
      illegal_q       <= '0;
      irq_enable_q    <= '0;
      irq_status_q    <= '0;
      irq_q           <= 1'b0;
    end else begin
      if (write_i.ctrl) begin
        run_q           <= ctrl_write.run;
        halt_on_error_q <= ctrl_write.halt_on_error;
        halted_q        <= 1'b0;
      end
      if (halt_event) begin
        run_q    <= 1'b0;
        halted_q <= 1'b1;
      end

      sticky_q <= sticky_d;

      if (push_refused_i) begin
        push_reason_q <= push_reason_i;
      end
      illegal_q    <= illegal_d;
      irq_enable_q <= irq_enable_d;
      irq_status_q <= irq_status_d;
      irq_q        <= (irq_status_q & irq_enable_q) != '0;
    end
  end

  // a halt stops starts in the cycle its error is reported, which is the first cycle in which
  // the post of the failing DMA command can grant a wait
  assign run   = run_q && !halt_event;
  assign run_o = run;
  assign irq_o = irq_q;

  // saturating result counters
  logic [CSR_W-1:0] ovf_q;
  logic [CSR_W-1:0] flush_q;
  logic [  CSR_W:0] ovf_sum;
  logic [  CSR_W:0] flush_sum;

  assign ovf_sum   = {1'b0, ovf_q} + (CSR_W + 1)'(ovf_count_i);
  assign flush_sum = {1'b0, flush_q} + (CSR_W + 1)'(flush_count_i);

  // a write leaves the counter at 0, without the results counted in its own cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ovf_q   <= '0;
      flush_q <= '0;
    end else begin
      if (write_i.ovf_count) begin
        ovf_q <= '0;
      end else begin
        ovf_q <= ovf_sum[CSR_W] ? '1 : ovf_sum[CSR_W-1:0];
      end
      if (write_i.flush_count) begin
        flush_q <= '0;
      end else begin
        flush_q <= flush_sum[CSR_W] ? '1 : flush_sum[CSR_W-1:0];
      end
    end
  end

  // last completed tag per list
  logic [ENGINES-1:0][TAG_W-1:0] last_tag_q;
  logic [ENGINES-1:0]            last_tag_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_tag_q       <= '0;
      last_tag_valid_q <= '0;
    end else begin
      for (int unsigned l = 0; l < ENGINES; l++) begin
        if (done_valid_i[l]) begin
          last_tag_q[l]       <= done_i[l].tag;
          last_tag_valid_q[l] <= 1'b1;
        end
      end
    end
  end

  // dma error log
  logic     [      LOG_COUNT_W-1:0] log_count;
  logic                             log_overflow;
  logic     [DMA_ERR_DROPPED_W-1:0] log_dropped;
  // verilator lint_off UNUSEDSIGNAL
  // an empty log shows an all-zero head, so its valid bit is not read
  dma_err_t                         log_head;
  // verilator lint_on UNUSEDSIGNAL

  mxu_dma_err_log #(
    .DROP_W(DMA_ERR_DROPPED_W)
  ) u_dma_err_log (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .err_i     (dma_err_i),
    .pop_i     (write_i.dma_err_pop && pop_write.pop),
    .clear_i   (write_i.dma_err_pop && pop_write.clear),
    .count_o   (log_count),
    .overflow_o(log_overflow),
    .dropped_o (log_dropped),
    .drop_o    (log_drop),
    .head_o    (log_head)
  );

  // math events reach the counters through a register, because the sequencer drives them
  // from its issue decision
  math_perf_t math_perf_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      math_perf_q <= '0;
    end else begin
      math_perf_q <= math_perf_i;
    end
  end

  // performance counters
  logic [PERF_COUNTERS-1:0][PERF_INC_W-1:0] perf_inc;
  logic [PERF_COUNTERS-1:0][     CSR_W-1:0] perf_count;

  always_comb begin
    perf_inc                    = '0;
    perf_inc[PERF_CYCLES]       = PERF_INC_W'(1);
    perf_inc[PERF_MATH_ACTIVE]  = PERF_INC_W'(math_perf_q.active);
    perf_inc[PERF_ISSUE]        = PERF_INC_W'(math_perf_q.issue);
    perf_inc[PERF_STALL_BANK]   = PERF_INC_W'(math_perf_q.stall_bank);
    perf_inc[PERF_STALL_SEM]    = PERF_INC_W'(sem_wait_i[ENG_MATH]);
    perf_inc[PERF_STALL_HAZARD] = PERF_INC_W'(math_perf_q.stall_hazard);
    for (int unsigned l = 0; l < ENGINES; l++) begin
      perf_inc[PERF_BUSY_DMA+l] = PERF_INC_W'(engine_busy_i[l]);
    end
    perf_inc[PERF_DMA_BYTES] = PERF_INC_W'(GRANULE_BYTES) *
        PERF_INC_W'($unsigned($countones(dma_moved_i)));
    perf_inc[PERF_SPAD_CONFLICT] = PERF_INC_W'(spad_conflict_i);
    perf_inc[PERF_EMPTY] = PERF_INC_W'(math_perf_q.empty);
  end

  mxu_csr_perf #(
    .COUNTERS(PERF_COUNTERS),
    .INC_W   (PERF_INC_W),
    .COUNT_W (CSR_W)
  ) u_perf (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .clear_i(write_i.perf_clear),
    .inc_i  (perf_inc),
    .count_o(perf_count)
  );

  // register values
  csr_ctrl_t                                  ctrl_read;
  csr_status_t                                status_read;
  csr_push_status_t                           push_status_read;
  csr_count_t                                 ovf_read;
  csr_count_t                                 flush_read;
  csr_last_tag_t                              last_tag_read;
  csr_dma_err_status_t                        log_status_read;
  csr_dma_err_info_t                          log_info_read;
  csr_dma_err_addr_lo_t                       log_addr_lo_read;
  csr_dma_err_addr_hi_t                       log_addr_hi_read;
  csr_count_t                                 perf_read;
  logic                 [$clog2(ENGINES)-1:0] list_index;

  assign list_index = read_i.index[$clog2(ENGINES)-1:0];

  always_comb begin
    ctrl_read                = '0;
    ctrl_read.run            = run;
    ctrl_read.halt_on_error  = halt_on_error_q;

    status_read              = '0;
    status_read.idle         = queues_empty_i && (engine_busy_i == '0) && axi_idle_i;
    status_read.quiet        = !run && !engine_busy_i[ENG_DMA] && axi_idle_i;
    status_read.run          = run;
    status_read.halted       = halted_q || halt_event;

    push_status_read         = '0;
    push_status_read.reason  = push_reason_q;

    ovf_read.count           = ovf_q;
    flush_read.count         = flush_q;

    last_tag_read            = '0;
    last_tag_read.tag        = last_tag_q[list_index];
    last_tag_read.valid      = last_tag_valid_q[list_index];

    log_status_read          = '0;
    log_status_read.held     = log_count;
    log_status_read.overflow = log_overflow;
    log_status_read.dropped  = log_dropped;

    log_info_read            = '0;
    log_info_read.tag        = log_head.tag;
    log_info_read.resp       = log_head.resp;

    log_addr_lo_read.addr    = log_head.addr[CSR_W-1:0];

    log_addr_hi_read         = '0;
    log_addr_hi_read.addr    = log_head.addr[AXI_ADDR_W-1:CSR_W];

    perf_read.count          = perf_count[read_i.index];
  end

  // read data of the registers kept here
  always_comb begin
    case (read_i.sel)
      REG_CTRL:            rdata_o = ctrl_read;
      REG_STATUS:          rdata_o = status_read;
      REG_PUSH_STATUS:     rdata_o = push_status_read;
      REG_ILLEGAL:         rdata_o = illegal_q;
      REG_STICKY:          rdata_o = sticky_q;
      REG_OVF_COUNT:       rdata_o = ovf_read;
      REG_FLUSH_COUNT:     rdata_o = flush_read;
      REG_LAST_TAG:        rdata_o = last_tag_read;
      REG_IRQ_ENABLE:      rdata_o = irq_enable_q;
      REG_IRQ_STATUS:      rdata_o = irq_status_q;
      REG_DMA_ERR_STATUS:  rdata_o = log_status_read;
      REG_DMA_ERR_INFO:    rdata_o = log_info_read;
      REG_DMA_ERR_ADDR_LO: rdata_o = log_addr_lo_read;
      REG_DMA_ERR_ADDR_HI: rdata_o = log_addr_hi_read;
      REG_PERF:            rdata_o = perf_read;
      REG_NONE, REG_ID, REG_CONFIG, REG_POOL, REG_QUEUE, REG_CMD, REG_DOORBELL, REG_SEM,
          REG_SEM_POST, REG_DMA_ERR_POP, REG_PERF_CLEAR: begin
        rdata_o = '0;
      end
      default: begin
        rdata_o = '0;
      end
    endcase
  end

`ifndef SYNTHESIS
  // disable iff reads rst_ni as a synchronous signal in the lint model only
  // verilator lint_off SYNCASYNCNET
  `MXU_ASSERT(csr_irq_known, !$isunknown(irq_o))
  `MXU_ASSERT(csr_halted_not_running, halted_q |-> !run_q)
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
