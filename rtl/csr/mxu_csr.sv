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
  input  logic [ 2:0] pprot_i,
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
  input  logic          [    ENGINES-1:0]                  sem_wait_i,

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

  csr_write_t             write;
  csr_read_t              read;
  logic       [CSR_W-1:0] status_rdata;
  cmd_head_t              staged_head;

  mxu_csr_regs #(
    .ROWS     (ROWS),
    .SPAD_ROWS(SPAD_ROWS),
    .AXI_ID_W (AXI_ID_W)
  ) u_regs (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .psel_i         (psel_i),
    .penable_i      (penable_i),
    .pwrite_i       (pwrite_i),
    .pprot_i        (pprot_i),
    .paddr_i        (paddr_i),
    .pwdata_i       (pwdata_i),
    .pstrb_i        (pstrb_i),
    .pready_o       (pready_o),
    .prdata_o       (prdata_o),
    .pslverr_o      (pslverr_o),
    .push_valid_o   (push_valid_o),
    .push_cmd_o     (push_cmd_o),
    .push_ack_i     (push_ack_i),
    .push_refused_i (push_refused_i),
    .sem_req_valid_o(sem_req_valid_o),
    .sem_req_o      (sem_req_o),
    .sem_ack_i      (sem_ack_i),
    .sem_refused_i  (sem_refused_i),
    .sem_value_i    (sem_value_i),
    .sem_max_i      (sem_max_i),
    .queue_count_i  (queue_count_i),
    .queue_room_i   (queue_room_i),
    .pool_free_i    (pool_free_i),
    .write_o        (write),
    .read_o         (read),
    .status_rdata_i (status_rdata)
  );

  // the head word of the staged command
  assign staged_head = push_cmd_o[31:0];

  mxu_csr_status u_status (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .write_i        (write),
    .staged_head_i  (staged_head),
    .read_i         (read),
    .rdata_o        (status_rdata),
    .run_o          (run_o),
    .irq_o          (irq_o),
    .push_refused_i (push_refused_i),
    .push_reason_i  (push_reason_i),
    .queues_empty_i (queues_empty_i),
    .done_valid_i   (done_valid_i),
    .done_i         (done_i),
    .engine_busy_i  (engine_busy_i),
    .sem_wait_i     (sem_wait_i),
    .axi_idle_i     (axi_idle_i),
    .unpack_evt_i   (unpack_evt_i),
    .ovf_count_i    (ovf_count_i),
    .flush_count_i  (flush_count_i),
    .pack_sat_i     (pack_sat_i),
    .dma_err_i      (dma_err_i),
    .dma_moved_i    (dma_moved_i),
    .math_perf_i    (math_perf_i),
    .spad_conflict_i(spad_conflict_i)
  );

`ifndef SYNTHESIS
  // disable iff reads rst_ni as a synchronous signal in the lint model only
  // verilator lint_off SYNCASYNCNET
  `MXU_ASSERT(csr_one_write, $onehot0({write.ctrl, write.sticky, write.ovf_count,
                                       write.flush_count, write.irq_enable, write.irq_status,
                                       write.dma_err_pop, write.perf_clear}))
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
