`include "mxu_assert.svh"

module mxu_csr_regs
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
  input  logic             psel_i,
  input  logic             penable_i,
  input  logic             pwrite_i,
  // verilator lint_off UNUSEDSIGNAL
  // pprot is ignored
  input  logic [      2:0] pprot_i,
  // verilator lint_on UNUSEDSIGNAL
  input  logic [     11:0] paddr_i,
  input  logic [CSR_W-1:0] pwdata_i,
  input  logic [      3:0] pstrb_i,
  output logic             pready_o,
  output logic [CSR_W-1:0] prdata_o,
  output logic             pslverr_o,

  // command path
  output logic                                             push_valid_o,
  output cmd_t                                             push_cmd_o,
  input  logic                                             push_ack_i,
  input  logic                                             push_refused_i,
  output logic                                             sem_req_valid_o,
  output sem_host_req_t                                    sem_req_o,
  input  logic                                             sem_ack_i,
  input  logic                                             sem_refused_i,
  input  logic          [  SEM_COUNT-1:0][      SEM_W-1:0] sem_value_i,
  input  logic          [  SEM_COUNT-1:0][      SEM_W-1:0] sem_max_i,
  input  logic          [    ENGINES-1:0][CMD_COUNT_W-1:0] queue_count_i,
  input  logic          [    ENGINES-1:0][CMD_COUNT_W-1:0] queue_room_i,
  input  logic          [CMD_COUNT_W-1:0]                  pool_free_i,

  // status part
  output csr_write_t             write_o,
  output csr_read_t              read_o,
  input  logic       [CSR_W-1:0] status_rdata_i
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

  localparam csr_id_t ID = '{value: 32'h4D58_5530};
  localparam int unsigned WORD_W = $clog2(CMD_WORDS);

  // address decode
  csr_reg_e                       sel;
  logic     [    CSR_INDEX_W-1:0] index;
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
    index = CSR_INDEX_W'((paddr_i - offset) >> 2);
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

  // semaphore request
  // verilator lint_off UNUSEDSIGNAL
  // reserved bits of the write data are ignored
  csr_sem_t      sem_write;
  csr_sem_post_t sem_post_write;
  // verilator lint_on UNUSEDSIGNAL
  sem_host_req_t sem_req_d;

  assign sem_write      = pwdata_i;
  assign sem_post_write = pwdata_i;

  always_comb begin
    sem_req_d = '0;
    if (sel == REG_SEM) begin
      sem_req_d.op    = SEM_OP_WRITE;
      sem_req_d.idx   = SEM_IDX_W'(index);
      sem_req_d.value = sem_write.value;
      sem_req_d.max   = sem_write.max;
    end else begin
      sem_req_d.op  = SEM_OP_POST;
      sem_req_d.idx = sem_post_write.sem;
    end
  end

  logic                      pslverr_q;
  logic          [CSR_W-1:0] prdata_q;
  logic          [CSR_W-1:0] rdata;
  logic                      push_valid_q;
  logic                      sem_req_valid_q;
  sem_host_req_t             sem_req_q;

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
  always_comb begin
    write_o             = '0;
    write_o.ctrl        = reg_write && (sel == REG_CTRL);
    write_o.sticky      = reg_write && (sel == REG_STICKY);
    write_o.ovf_count   = reg_write && (sel == REG_OVF_COUNT);
    write_o.flush_count = reg_write && (sel == REG_FLUSH_COUNT);
    write_o.irq_enable  = reg_write && (sel == REG_IRQ_ENABLE);
    write_o.irq_status  = reg_write && (sel == REG_IRQ_STATUS);
    write_o.dma_err_pop = reg_write && (sel == REG_DMA_ERR_POP);
    write_o.perf_clear  = reg_write && (sel == REG_PERF_CLEAR);
    write_o.data        = pwdata_i;
  end

  // staging registers
  logic [CMD_WORDS-1:0][CSR_W-1:0] cmd_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_q <= '0;
    end else if (reg_write && (sel == REG_CMD)) begin
      cmd_q[index[WORD_W-1:0]] <= pwdata_i;
    end
  end

  assign push_cmd_o = cmd_t'(cmd_q);

  // registers read from the ports
  csr_config_t config_read;
  csr_pool_t   pool_read;
  csr_queue_t  queue_read;
  csr_sem_t    sem_read;

  always_comb begin
    config_read                = '0;
    config_read.rows           = 8'(ROWS);
    config_read.spad_rows_log2 = 8'($clog2(SPAD_ROWS));
    config_read.axi_id_w       = 8'(AXI_ID_W);

    pool_read                  = '0;
    pool_read.free             = pool_free_i;

    queue_read                 = '0;
    queue_read.count           = queue_count_i[list_index];
    queue_read.room            = queue_room_i[list_index];

    sem_read                   = '0;
    sem_read.value             = sem_value_i[index[SEM_IDX_W-1:0]];
    sem_read.max               = sem_max_i[index[SEM_IDX_W-1:0]];
  end

  // read data
  assign read_o = '{sel: sel, index: index};

  always_comb begin
    rdata = '0;
    case (sel)
      REG_ID:     rdata = ID;
      REG_CONFIG: rdata = config_read;
      REG_POOL:   rdata = pool_read;
      REG_QUEUE:  rdata = queue_read;
      REG_CMD:    rdata = cmd_q[index[WORD_W-1:0]];
      REG_SEM:    rdata = sem_read;
      REG_CTRL, REG_STATUS, REG_PUSH_STATUS, REG_ILLEGAL, REG_STICKY, REG_OVF_COUNT,
          REG_FLUSH_COUNT, REG_LAST_TAG, REG_IRQ_ENABLE, REG_IRQ_STATUS, REG_DMA_ERR_STATUS,
          REG_DMA_ERR_INFO, REG_DMA_ERR_ADDR_LO, REG_DMA_ERR_ADDR_HI, REG_PERF: begin
        rdata = status_rdata_i;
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
  logic                            cmd_write_done;
  logic [   WORD_W-1:0]            staged_word;
  logic [CMD_WORDS-1:0][CSR_W-1:0] staged_q;

  assign cmd_write_done = psel_i && penable_i && pready_o && pwrite_i && !pslverr_o
                       && (paddr_i >= CMD_OFFSET) && (paddr_i < CMD_OFFSET + 12'(4 * CMD_WORDS));
  assign staged_word = WORD_W'((paddr_i - CMD_OFFSET) >> 2);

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
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
