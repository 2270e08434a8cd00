`include "mxu_assert.svh"

module mxu_csr
  import mxu_pkg::*;
  import mxu_csr_pkg::*;
#(
  parameter int unsigned ROWS = 8,
  parameter int unsigned SPAD_ROWS = SPAD_DEPTH,
  parameter int unsigned AXI_ID_W = 4
) (
  input logic clk_i,
  input logic rst_ni,

  // apb4 completer
  input  logic        psel_i,
  input  logic        penable_i,
  input  logic        pwrite_i,
  // verilator lint_off UNUSEDSIGNAL
  // pprot is ignored
  input  logic [ 2:0] pprot_i,
  // verilator lint_on UNUSEDSIGNAL
  input  logic [11:0] paddr_i,
  input  logic [31:0] pwdata_i,
  input  logic [ 3:0] pstrb_i,
  output logic        pready_o,
  output logic [31:0] prdata_o,
  output logic        pslverr_o,

  // command path
  output logic                                             run_o,
  output logic                                             push_valid_o,
  output cmd_t                                             push_cmd_o,
  input  logic                                             push_ack_i,
  input  logic                                             push_refused_i,
  input  refuse_e                                          push_reason_i,
  output logic                                             sem_req_valid_o,
  output sem_host_req_t                                    sem_req_o,
  input  logic                                             sem_ack_i,
  input  logic                                             sem_refused_i,
  input  logic          [  SEM_COUNT-1:0][      SEM_W-1:0] sem_value_i,
  input  logic          [  SEM_COUNT-1:0][      SEM_W-1:0] sem_max_i,
  input  logic          [    ENGINES-1:0][CMD_COUNT_W-1:0] queue_count_i,
  input  logic          [    ENGINES-1:0][CMD_COUNT_W-1:0] queue_room_i,
  input  logic          [CMD_COUNT_W-1:0]                  pool_free_i,
  input  logic                                             queues_empty_i,
  input  logic          [    ENGINES-1:0]                  done_valid_i,
  input  done_t         [    ENGINES-1:0]                  done_i,
  input  logic          [    ENGINES-1:0]                  engine_busy_i,
  // verilator lint_off UNUSEDSIGNAL
  // only the math engine's semaphore stall is counted
  input  logic          [    ENGINES-1:0]                  sem_wait_i,
  // verilator lint_on UNUSEDSIGNAL

  // status and counters
  input logic                                               axi_idle_i,
  input unpack_evt_t [               1:0]                   unpack_evt_i,
  input logic        [RESULT_COUNT_W-1:0]                   ovf_count_i,
  input logic        [RESULT_COUNT_W-1:0]                   flush_count_i,
  input logic                                               pack_sat_i,
  input dma_err_t                                           dma_err_i,
  input logic        [               1:0][DMA_GRANULES-1:0] dma_moved_i,
  input math_perf_t                                         math_perf_i,
  input logic                                               spad_conflict_i,

  output logic irq_o
);

  // register map
  localparam logic [11:0] ID_OFFSET = 12'h000;
  localparam logic [11:0] CONFIG_OFFSET = 12'h004;
  localparam logic [11:0] CTRL_OFFSET = 12'h008;
  localparam logic [11:0] STATUS_OFFSET = 12'h00C;
  localparam logic [11:0] POOL_OFFSET = 12'h010;
  localparam logic [11:0] QUEUE_OFFSET = 12'h020;
  localparam logic [11:0] CMD_OFFSET = 12'h040;
  localparam logic [11:0] DOORBELL_OFFSET = 12'h060;
  localparam logic [11:0] PUSH_STATUS_OFFSET = 12'h064;
  localparam logic [11:0] ILLEGAL_OFFSET = 12'h068;
  localparam logic [11:0] SEM_OFFSET = 12'h080;
  localparam logic [11:0] SEM_POST_OFFSET = 12'h0A0;
  localparam logic [11:0] STICKY_OFFSET = 12'h100;
  localparam logic [11:0] OVF_COUNT_OFFSET = 12'h104;
  localparam logic [11:0] FLUSH_COUNT_OFFSET = 12'h108;
  localparam logic [11:0] LAST_TAG_OFFSET = 12'h120;
  localparam logic [11:0] IRQ_ENABLE_OFFSET = 12'h140;
  localparam logic [11:0] IRQ_STATUS_OFFSET = 12'h144;
  localparam logic [11:0] DMA_ERR_STATUS_OFFSET = 12'h180;
  localparam logic [11:0] DMA_ERR_INFO_OFFSET = 12'h184;
  localparam logic [11:0] DMA_ERR_ADDR_LO_OFFSET = 12'h188;
  localparam logic [11:0] DMA_ERR_ADDR_HI_OFFSET = 12'h18C;
  localparam logic [11:0] DMA_ERR_POP_OFFSET = 12'h190;
  localparam logic [11:0] PERF_CLEAR_OFFSET = 12'h1FC;
  localparam logic [11:0] PERF_OFFSET = 12'h200;

  localparam logic [31:0] ID_VALUE = 32'h4D58_5530;
  localparam int unsigned PERF_COUNTERS = 14;
  localparam int unsigned PERF_INC_W = 7;
  localparam int unsigned INDEX_W = 4;
  localparam int unsigned STICKY_W = 9;
  localparam int unsigned IRQ_W = 9;
  localparam int unsigned DROP_W = 16;
  localparam int unsigned LOG_COUNT_W = $clog2(DMA_ERR_LOG_DEPTH + 1);
  localparam int unsigned SPAD_ROWS_LOG2 = $clog2(SPAD_ROWS);

  // sticky bits
  localparam int unsigned STICKY_NAN_INF = 0;
  localparam int unsigned STICKY_SCALE_SAT = 1;
  localparam int unsigned STICKY_FP8_FLUSH = 2;
  localparam int unsigned STICKY_REFUSED = 3;
  localparam int unsigned STICKY_ILLEGAL = 4;
  localparam int unsigned STICKY_DMA_ERR = 5;
  localparam int unsigned STICKY_OVERFLOW = 6;
  localparam int unsigned STICKY_FLUSH = 7;
  localparam int unsigned STICKY_PACK_SAT = 8;

  // interrupt bits
  localparam int unsigned IRQ_DMA_ERR = 5;
  localparam int unsigned IRQ_ILLEGAL = 6;
  localparam int unsigned IRQ_NUMERIC = 7;
  localparam int unsigned IRQ_LOG_OVERFLOW = 8;

  // fixed perf counters
  localparam int unsigned PERF_CYCLES = 0;
  localparam int unsigned PERF_MATH_ACTIVE = 1;
  localparam int unsigned PERF_ISSUE = 2;
  localparam int unsigned PERF_STALL_BANK = 3;
  localparam int unsigned PERF_STALL_SEM = 4;
  localparam int unsigned PERF_STALL_HAZARD = 5;
  localparam int unsigned PERF_BUSY = 6;
  localparam int unsigned PERF_DMA_BYTES = 11;
  localparam int unsigned PERF_SPAD_CONFLICT = 12;
  localparam int unsigned PERF_EMPTY = 13;

  // address decode
  csr_reg_e                       sel;
  logic     [        INDEX_W-1:0] index;
  logic     [$clog2(ENGINES)-1:0] list_index;

  function automatic logic in_array(input logic [11:0] addr, input logic [11:0] base,
                                    input int unsigned entries);
    return (addr >= base) && (32'(addr) < 32'(base) + 4 * entries);
  endfunction

  always_comb begin
    logic [11:0] offset;
    sel    = REG_NONE;
    offset = '0;
    if (paddr_i[1:0] == 2'b00) begin
      if (in_array(paddr_i, QUEUE_OFFSET, ENGINES)) begin
        sel    = REG_QUEUE;
        offset = QUEUE_OFFSET;
      end else if (in_array(paddr_i, CMD_OFFSET, CMD_WORDS)) begin
        sel    = REG_CMD;
        offset = CMD_OFFSET;
      end else if (in_array(paddr_i, SEM_OFFSET, SEM_COUNT)) begin
        sel    = REG_SEM;
        offset = SEM_OFFSET;
      end else if (in_array(paddr_i, LAST_TAG_OFFSET, ENGINES)) begin
        sel    = REG_LAST_TAG;
        offset = LAST_TAG_OFFSET;
      end else if (in_array(paddr_i, PERF_OFFSET, PERF_COUNTERS)) begin
        sel    = REG_PERF;
        offset = PERF_OFFSET;
      end else begin
        case (paddr_i)
          ID_OFFSET:              sel = REG_ID;
          CONFIG_OFFSET:          sel = REG_CONFIG;
          CTRL_OFFSET:            sel = REG_CTRL;
          STATUS_OFFSET:          sel = REG_STATUS;
          POOL_OFFSET:            sel = REG_POOL;
          DOORBELL_OFFSET:        sel = REG_DOORBELL;
          PUSH_STATUS_OFFSET:     sel = REG_PUSH_STATUS;
          ILLEGAL_OFFSET:         sel = REG_ILLEGAL;
          SEM_POST_OFFSET:        sel = REG_SEM_POST;
          STICKY_OFFSET:          sel = REG_STICKY;
          OVF_COUNT_OFFSET:       sel = REG_OVF_COUNT;
          FLUSH_COUNT_OFFSET:     sel = REG_FLUSH_COUNT;
          IRQ_ENABLE_OFFSET:      sel = REG_IRQ_ENABLE;
          IRQ_STATUS_OFFSET:      sel = REG_IRQ_STATUS;
          DMA_ERR_STATUS_OFFSET:  sel = REG_DMA_ERR_STATUS;
          DMA_ERR_INFO_OFFSET:    sel = REG_DMA_ERR_INFO;
          DMA_ERR_ADDR_LO_OFFSET: sel = REG_DMA_ERR_ADDR_LO;
          DMA_ERR_ADDR_HI_OFFSET: sel = REG_DMA_ERR_ADDR_HI;
          DMA_ERR_POP_OFFSET:     sel = REG_DMA_ERR_POP;
          PERF_CLEAR_OFFSET:      sel = REG_PERF_CLEAR;
          default:                sel = REG_NONE;
        endcase
      end
    end
    index = INDEX_W'((paddr_i - offset) >> 2);
  end

  assign list_index = index[$clog2(ENGINES)-1:0];

  logic writable;

  assign writable = sel inside {REG_CTRL, REG_CMD, REG_DOORBELL, REG_SEM, REG_SEM_POST, REG_STICKY,
                                REG_OVF_COUNT, REG_FLUSH_COUNT, REG_IRQ_ENABLE, REG_IRQ_STATUS,
                                REG_DMA_ERR_POP, REG_PERF_CLEAR};

  // doorbell and semaphore writes wait for the command path's answer, and every other
  // access completes in its first access cycle
  logic busy_q;
  logic pready_q;
  logic setup;
  logic access_error;
  logic write_ok;
  logic issue_push;
  logic issue_sem;
  logic reg_write;
  logic answer;
  logic answer_error;

  // a setup cycle in the last cycle of reset is missed, so such a transfer is taken in its
  // first access cycle instead
  assign setup        = psel_i && !busy_q && !pready_q;
  assign access_error = (sel == REG_NONE) || (pwrite_i && (!writable || (pstrb_i != 4'hF)));
  assign write_ok     = setup && pwrite_i && !access_error;
  assign issue_push   = write_ok && (sel == REG_DOORBELL);
  assign issue_sem    = write_ok && ((sel == REG_SEM) || (sel == REG_SEM_POST));
  assign reg_write    = write_ok && !issue_push && !issue_sem;
  assign answer       = busy_q && (push_ack_i || push_refused_i || sem_ack_i || sem_refused_i);
  assign answer_error = push_refused_i || sem_refused_i;

  logic                 pslverr_q;
  logic          [31:0] prdata_q;
  logic          [31:0] rdata;
  logic                 push_valid_q;
  logic                 sem_req_valid_q;
  sem_host_req_t        sem_req_d;
  sem_host_req_t        sem_req_q;

  always_comb begin
    sem_req_d = '0;
    if (sel == REG_SEM) begin
      sem_req_d.op    = SEM_OP_WRITE;
      sem_req_d.idx   = SEM_IDX_W'(index);
      sem_req_d.value = pwdata_i[3:0];
      sem_req_d.max   = pwdata_i[11:8];
    end else begin
      sem_req_d.op  = SEM_OP_POST;
      sem_req_d.idx = pwdata_i[SEM_IDX_W-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q          <= 1'b0;
      pready_q        <= 1'b0;
      pslverr_q       <= 1'b0;
      prdata_q        <= '0;
      push_valid_q    <= 1'b0;
      sem_req_valid_q <= 1'b0;
      sem_req_q       <= '0;
    end else begin
      pready_q        <= (setup && !issue_push && !issue_sem) || answer;
      pslverr_q       <= setup ? access_error : answer_error;
      prdata_q        <= (setup && !pwrite_i) ? rdata : '0;
      push_valid_q    <= issue_push;
      sem_req_valid_q <= issue_sem;
      if (issue_push || issue_sem) begin
        busy_q <= 1'b1;
      end else if (answer) begin
        busy_q <= 1'b0;
      end
      if (issue_sem) begin
        sem_req_q <= sem_req_d;
      end
    end
  end

  assign pready_o        = pready_q;
  assign pslverr_o       = pslverr_q;
  assign prdata_o        = prdata_q;
  assign push_valid_o    = push_valid_q;
  assign sem_req_valid_o = sem_req_valid_q;
  assign sem_req_o       = sem_req_q;

  // register writes
  logic write_ctrl;
  logic write_sticky;
  logic write_ovf;
  logic write_flush;
  logic write_irq_enable;
  logic write_irq_status;
  logic write_pop;
  logic write_perf_clear;

  assign write_ctrl       = reg_write && (sel == REG_CTRL);
  assign write_sticky     = reg_write && (sel == REG_STICKY);
  assign write_ovf        = reg_write && (sel == REG_OVF_COUNT);
  assign write_flush      = reg_write && (sel == REG_FLUSH_COUNT);
  assign write_irq_enable = reg_write && (sel == REG_IRQ_ENABLE);
  assign write_irq_status = reg_write && (sel == REG_IRQ_STATUS);
  assign write_pop        = reg_write && (sel == REG_DMA_ERR_POP);
  assign write_perf_clear = reg_write && (sel == REG_PERF_CLEAR);

  // staging registers
  logic [CMD_WORDS-1:0][31:0] cmd_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_q <= '0;
    end else if (reg_write && (sel == REG_CMD)) begin
      cmd_q[index[$clog2(CMD_WORDS)-1:0]] <= pwdata_i;
    end
  end

  assign push_cmd_o = cmd_t'(cmd_q);

  // command events
  logic                     illegal_event;
  logic                     refused_event;
  logic                     dma_err_event;
  logic                     log_drop;
  logic      [STICKY_W-1:0] sticky_set;
  logic                     numeric_event;
  logic                     halt_event;
  // verilator lint_off UNUSEDSIGNAL
  // the illegal-command record keeps only the opcode and tag of the head
  cmd_head_t                staged_head;
  // verilator lint_on UNUSEDSIGNAL

  assign staged_head = cmd_q[0];
  assign illegal_event = push_refused_i
                      && (push_reason_i inside {REFUSE_OPCODE, REFUSE_FORMAT, REFUSE_COUNT,
                                                REFUSE_ALIGN});
  assign refused_event = push_refused_i && (push_reason_i inside {REFUSE_FULL, REFUSE_LIST_FULL});
  assign dma_err_event = dma_err_i.valid;

  always_comb begin
    sticky_set                   = '0;
    sticky_set[STICKY_NAN_INF]   = unpack_evt_i[0].nan_inf || unpack_evt_i[1].nan_inf;
    sticky_set[STICKY_SCALE_SAT] = unpack_evt_i[0].scale_sat || unpack_evt_i[1].scale_sat;
    sticky_set[STICKY_FP8_FLUSH] = unpack_evt_i[0].fp8_flush || unpack_evt_i[1].fp8_flush;
    sticky_set[STICKY_REFUSED]   = refused_event;
    sticky_set[STICKY_ILLEGAL]   = illegal_event;
    sticky_set[STICKY_DMA_ERR]   = dma_err_event;
    sticky_set[STICKY_OVERFLOW]  = ovf_count_i != '0;
    sticky_set[STICKY_FLUSH]     = flush_count_i != '0;
    sticky_set[STICKY_PACK_SAT]  = pack_sat_i;
  end

  assign numeric_event = sticky_set[STICKY_NAN_INF] || sticky_set[STICKY_SCALE_SAT]
                      || sticky_set[STICKY_FP8_FLUSH] || sticky_set[STICKY_OVERFLOW]
                      || sticky_set[STICKY_FLUSH] || sticky_set[STICKY_PACK_SAT];

  // control, status and sticky state
  logic                   run_q;
  logic                   halt_on_error_q;
  logic                   halted_q;
  logic    [STICKY_W-1:0] sticky_q;
  refuse_e                push_reason_q;
  refuse_e                illegal_reason_q;
  logic    [         3:0] illegal_opcode_q;
  logic    [   TAG_W-1:0] illegal_tag_q;
  logic    [   IRQ_W-1:0] irq_enable_q;
  logic    [   IRQ_W-1:0] irq_status_q;
  logic    [   IRQ_W-1:0] irq_set;
  logic                   irq_q;
  logic                   run;

  assign halt_event = halt_on_error_q && (illegal_event || dma_err_event);

  always_comb begin
    irq_set = '0;
    for (int unsigned l = 0; l < ENGINES; l++) begin
      irq_set[l] = done_valid_i[l] && done_i[l].irq;
    end
    irq_set[IRQ_DMA_ERR]      = dma_err_event;
    irq_set[IRQ_ILLEGAL]      = illegal_event;
    irq_set[IRQ_NUMERIC]      = numeric_event;
    irq_set[IRQ_LOG_OVERFLOW] = log_drop;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q            <= 1'b0;
      halt_on_error_q  <= 1'b0;
      halted_q         <= 1'b0;
      sticky_q         <= '0;
      push_reason_q    <= REFUSE_NONE;
      illegal_reason_q <= REFUSE_NONE;
      illegal_opcode_q <= '0;
      illegal_tag_q    <= '0;
      irq_enable_q     <= '0;
      irq_status_q     <= '0;
      irq_q            <= 1'b0;
    end else begin
      if (write_ctrl) begin
        run_q           <= pwdata_i[0];
        halt_on_error_q <= pwdata_i[1];
        halted_q        <= 1'b0;
      end
      if (halt_event) begin
        run_q    <= 1'b0;
        halted_q <= 1'b1;
      end

      sticky_q <= (sticky_q & ~(write_sticky ? pwdata_i[STICKY_W-1:0] : '0)) | sticky_set;

      if (push_refused_i) begin
        push_reason_q <= push_reason_i;
      end
      if (illegal_event && !sticky_q[STICKY_ILLEGAL]) begin
        illegal_reason_q <= push_reason_i;
        illegal_opcode_q <= staged_head.opcode;
        illegal_tag_q    <= staged_head.tag;
      end

      if (write_irq_enable) begin
        irq_enable_q <= pwdata_i[IRQ_W-1:0];
      end
      irq_status_q <= (irq_status_q & ~(write_irq_status ? pwdata_i[IRQ_W-1:0] : '0)) | irq_set;
      irq_q        <= (irq_status_q & irq_enable_q) != '0;
    end
  end

  // a halt stops starts in the cycle its error is reported, which is the first cycle in which
  // the post of the failing DMA command can grant a wait
  assign run   = run_q && !halt_event;
  assign run_o = run;
  assign irq_o = irq_q;

  // saturating result counters
  logic [31:0] ovf_q;
  logic [31:0] flush_q;
  logic [32:0] ovf_sum;
  logic [32:0] flush_sum;

  assign ovf_sum   = {1'b0, ovf_q} + 33'(ovf_count_i);
  assign flush_sum = {1'b0, flush_q} + 33'(flush_count_i);

  // a write leaves the counter at 0, without the results counted in its own cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ovf_q   <= '0;
      flush_q <= '0;
    end else begin
      if (write_ovf) begin
        ovf_q <= '0;
      end else begin
        ovf_q <= ovf_sum[32] ? '1 : ovf_sum[31:0];
      end
      if (write_flush) begin
        flush_q <= '0;
      end else begin
        flush_q <= flush_sum[32] ? '1 : flush_sum[31:0];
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
  logic     [LOG_COUNT_W-1:0] log_count;
  logic                       log_overflow;
  logic     [     DROP_W-1:0] log_dropped;
  // verilator lint_off UNUSEDSIGNAL
  // an empty log shows an all-zero head, so its valid bit is not read
  dma_err_t                   log_head;
  // verilator lint_on UNUSEDSIGNAL

  mxu_dma_err_log #(
    .DROP_W(DROP_W)
  ) u_dma_err_log (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .err_i     (dma_err_i),
    .pop_i     (write_pop && pwdata_i[0]),
    .clear_i   (write_pop && pwdata_i[1]),
    .count_o   (log_count),
    .overflow_o(log_overflow),
    .dropped_o (log_dropped),
    .drop_o    (log_drop),
    .head_o    (log_head)
  );

  // performance counters
  logic [PERF_COUNTERS-1:0][PERF_INC_W-1:0] perf_inc;
  logic [PERF_COUNTERS-1:0][          31:0] perf_count;

  always_comb begin
    perf_inc                    = '0;
    perf_inc[PERF_CYCLES]       = PERF_INC_W'(1);
    perf_inc[PERF_MATH_ACTIVE]  = PERF_INC_W'(math_perf_i.active);
    perf_inc[PERF_ISSUE]        = PERF_INC_W'(math_perf_i.issue);
    perf_inc[PERF_STALL_BANK]   = PERF_INC_W'(math_perf_i.stall_bank);
    perf_inc[PERF_STALL_SEM]    = PERF_INC_W'(sem_wait_i[ENG_MATH]);
    perf_inc[PERF_STALL_HAZARD] = PERF_INC_W'(math_perf_i.stall_hazard);
    for (int unsigned l = 0; l < ENGINES; l++) begin
      perf_inc[PERF_BUSY+l] = PERF_INC_W'(engine_busy_i[l]);
    end
    perf_inc[PERF_DMA_BYTES] = PERF_INC_W'(GRANULE_BYTES) *
        PERF_INC_W'($unsigned($countones(dma_moved_i)));
    perf_inc[PERF_SPAD_CONFLICT] = PERF_INC_W'(spad_conflict_i);
    perf_inc[PERF_EMPTY] = PERF_INC_W'(math_perf_i.empty);
  end

  mxu_csr_perf #(
    .COUNTERS(PERF_COUNTERS),
    .INC_W   (PERF_INC_W)
  ) u_perf (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .clear_i(write_perf_clear),
    .inc_i  (perf_inc),
    .count_o(perf_count)
  );

  // read data
  logic idle;
  logic quiet;

  assign idle  = queues_empty_i && (engine_busy_i == '0) && axi_idle_i;
  assign quiet = !run && !engine_busy_i[ENG_DMA] && axi_idle_i;

  always_comb begin
    rdata = '0;
    case (sel)
      REG_ID: begin
        rdata = ID_VALUE;
      end
      REG_CONFIG: begin
        rdata[7:0]   = 8'(ROWS);
        rdata[15:8]  = 8'(SPAD_ROWS_LOG2);
        rdata[23:16] = 8'(AXI_ID_W);
      end
      REG_CTRL: begin
        rdata[0] = run;
        rdata[1] = halt_on_error_q;
      end
      REG_STATUS: begin
        rdata[0] = idle;
        rdata[1] = quiet;
        rdata[2] = run;
        rdata[3] = halted_q || halt_event;
      end
      REG_POOL: begin
        rdata[CMD_COUNT_W-1:0] = pool_free_i;
      end
      REG_QUEUE: begin
        rdata[CMD_COUNT_W-1:0] = queue_count_i[list_index];
        rdata[16+:CMD_COUNT_W] = queue_room_i[list_index];
      end
      REG_CMD: begin
        rdata = cmd_q[index[$clog2(CMD_WORDS)-1:0]];
      end
      REG_PUSH_STATUS: begin
        rdata[3:0] = push_reason_q;
      end
      REG_ILLEGAL: begin
        rdata[3:0]       = illegal_reason_q;
        rdata[11:8]      = illegal_opcode_q;
        rdata[16+:TAG_W] = illegal_tag_q;
      end
      REG_SEM: begin
        rdata[3:0]  = sem_value_i[index[SEM_IDX_W-1:0]];
        rdata[11:8] = sem_max_i[index[SEM_IDX_W-1:0]];
      end
      REG_STICKY: begin
        rdata[STICKY_W-1:0] = sticky_q;
      end
      REG_OVF_COUNT: begin
        rdata = ovf_q;
      end
      REG_FLUSH_COUNT: begin
        rdata = flush_q;
      end
      REG_LAST_TAG: begin
        rdata[TAG_W-1:0] = last_tag_q[list_index];
        rdata[31]        = last_tag_valid_q[list_index];
      end
      REG_IRQ_ENABLE: begin
        rdata[IRQ_W-1:0] = irq_enable_q;
      end
      REG_IRQ_STATUS: begin
        rdata[IRQ_W-1:0] = irq_status_q;
      end
      REG_DMA_ERR_STATUS: begin
        rdata[LOG_COUNT_W-1:0] = log_count;
        rdata[8]               = log_overflow;
        rdata[31:16]           = log_dropped;
      end
      REG_DMA_ERR_INFO: begin
        rdata[TAG_W-1:0] = log_head.tag;
        rdata[9:8]       = log_head.resp;
      end
      REG_DMA_ERR_ADDR_LO: begin
        rdata = log_head.addr[31:0];
      end
      REG_DMA_ERR_ADDR_HI: begin
        rdata[AXI_ADDR_W-33:0] = log_head.addr[AXI_ADDR_W-1:32];
      end
      REG_PERF: begin
        rdata = perf_count[index];
      end
      REG_NONE, REG_DOORBELL, REG_SEM_POST, REG_DMA_ERR_POP, REG_PERF_CLEAR: begin
        rdata = '0;
      end
      default: begin
        rdata = '0;
      end
    endcase
  end

`ifndef SYNTHESIS
  // disable iff reads rst_ni as a synchronous signal in the lint model only
  // verilator lint_off SYNCASYNCNET

  // requests of the command path from the request cycle to the answer
  logic push_outstanding_q;
  logic sem_outstanding_q;
  logic outstanding;

  assign outstanding = push_outstanding_q || sem_outstanding_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_outstanding_q <= 1'b0;
      sem_outstanding_q  <= 1'b0;
    end else begin
      push_outstanding_q <= push_valid_o || (push_outstanding_q && !(push_ack_i || push_refused_i));
      sem_outstanding_q <= sem_req_valid_o || (sem_outstanding_q && !(sem_ack_i || sem_refused_i));
    end
  end

  // command words of completed apb writes
  logic                               cmd_write_done;
  logic [$clog2(CMD_WORDS)-1:0]       staged_word;
  logic [        CMD_WORDS-1:0][31:0] staged_q;

  assign cmd_write_done = psel_i && penable_i && pready_o && pwrite_i && !pslverr_o
                       && (paddr_i >= CMD_OFFSET) && (paddr_i < CMD_OFFSET + 12'(4 * CMD_WORDS));
  assign staged_word = $clog2(CMD_WORDS)'((paddr_i - CMD_OFFSET) >> 2);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      staged_q <= '0;
    end else if (cmd_write_done) begin
      staged_q[staged_word] <= pwdata_i;
    end
  end

  `MXU_ASSERT_KNOWN(csr_apb_ctrl_known, {psel_i, penable_i})
  `MXU_ASSERT(csr_apb_addr_known, psel_i |-> !$isunknown({paddr_i, pwrite_i, pprot_i}))
  `MXU_ASSUME(csr_apb_access_after_setup, (psel_i && penable_i) |-> $past(psel_i))
  `MXU_ASSERT(csr_apb_ready_in_access, pready_o |-> (psel_i && penable_i))
  `MXU_ASSERT(csr_apb_error_with_ready, pslverr_o |-> pready_o)
  `MXU_ASSUME(csr_apb_held_in_access,
              (psel_i && penable_i && !pready_o) |=> (psel_i && penable_i && $stable
              ({paddr_i, pwrite_i, pwdata_i, pstrb_i})))
  `MXU_ASSERT(
      csr_one_request,
      (push_valid_o || sem_req_valid_o) |-> (!(push_valid_o && sem_req_valid_o) && !outstanding))
  `MXU_ASSUME(csr_answer_when_busy,
              (push_ack_i || push_refused_i || sem_ack_i || sem_refused_i) |-> busy_q)
  `MXU_ASSERT(csr_push_cmd_staged,
              (push_valid_o || push_outstanding_q) |-> (push_cmd_o == cmd_t'(staged_q)))
  `MXU_ASSERT(csr_irq_known, !$isunknown(irq_o))
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
