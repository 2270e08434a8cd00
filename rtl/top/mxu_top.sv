`include "mxu_assert.svh"

module mxu_top
  import mxu_pkg::*;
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

  // axi4 manager
  output logic [  AXI_ID_W-1:0] m_axi_awid_o,
  output logic [AXI_ADDR_W-1:0] m_axi_awaddr_o,
  output logic [           7:0] m_axi_awlen_o,
  output logic [           2:0] m_axi_awsize_o,
  output logic [           1:0] m_axi_awburst_o,
  output logic                  m_axi_awlock_o,
  output logic [           3:0] m_axi_awcache_o,
  output logic [           2:0] m_axi_awprot_o,
  output logic [           3:0] m_axi_awqos_o,
  output logic                  m_axi_awvalid_o,
  input  logic                  m_axi_awready_i,
  output logic [AXI_DATA_W-1:0] m_axi_wdata_o,
  output logic [AXI_STRB_W-1:0] m_axi_wstrb_o,
  output logic                  m_axi_wlast_o,
  output logic                  m_axi_wvalid_o,
  input  logic                  m_axi_wready_i,
  input  logic [  AXI_ID_W-1:0] m_axi_bid_i,
  input  logic [           1:0] m_axi_bresp_i,
  input  logic                  m_axi_bvalid_i,
  output logic                  m_axi_bready_o,
  output logic [  AXI_ID_W-1:0] m_axi_arid_o,
  output logic [AXI_ADDR_W-1:0] m_axi_araddr_o,
  output logic [           7:0] m_axi_arlen_o,
  output logic [           2:0] m_axi_arsize_o,
  output logic [           1:0] m_axi_arburst_o,
  output logic                  m_axi_arlock_o,
  output logic [           3:0] m_axi_arcache_o,
  output logic [           2:0] m_axi_arprot_o,
  output logic [           3:0] m_axi_arqos_o,
  output logic                  m_axi_arvalid_o,
  input  logic                  m_axi_arready_i,
  input  logic [  AXI_ID_W-1:0] m_axi_rid_i,
  input  logic [AXI_DATA_W-1:0] m_axi_rdata_i,
  input  logic [           1:0] m_axi_rresp_i,
  input  logic                  m_axi_rlast_i,
  input  logic                  m_axi_rvalid_i,
  output logic                  m_axi_rready_o,

  output logic irq_o
);

  localparam int unsigned SLOTS = ROWS * COLS;

  // reset synchronizer
  logic rst_n;

  mxu_rst_sync u_rst_sync (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .rst_no(rst_n)
  );

  // control path
  logic                                                    run;
  logic                                                    push_valid;
  cmd_t                                                    push_cmd;
  logic                                                    push_ack;
  logic                                                    push_refused;
  refuse_e                                                 push_reason;
  logic                                                    sem_req_valid;
  sem_host_req_t                                           sem_req;
  logic                                                    sem_ack;
  logic                                                    sem_refused;
  logic          [     SEM_COUNT-1:0][          SEM_W-1:0] sem_value;
  logic          [     SEM_COUNT-1:0][          SEM_W-1:0] sem_max;
  logic          [       ENGINES-1:0][    CMD_COUNT_W-1:0] queue_count;
  logic          [       ENGINES-1:0][    CMD_COUNT_W-1:0] queue_room;
  logic          [   CMD_COUNT_W-1:0]                      pool_free;
  logic                                                    queues_empty;

  logic          [       ENGINES-1:0]                      eng_cmd_valid;
  cmd_t          [       ENGINES-1:0]                      eng_cmd;
  logic          [       ENGINES-1:0]                      eng_cmd_ready;
  logic          [       ENGINES-1:0]                      eng_cmd_start;
  logic          [       ENGINES-1:0]                      eng_sem_wait;
  logic          [       ENGINES-1:0]                      eng_done_valid;
  done_t         [       ENGINES-1:0]                      eng_done;
  logic          [       ENGINES-1:0]                      eng_done_ready;
  logic          [       ENGINES-1:0]                      eng_busy;
  logic          [       ENGINES-1:0]                      done_valid;
  done_t         [       ENGINES-1:0]                      done;

  // scratchpad requesters
  logic          [               1:0][UNPACK_GRANULES-1:0] unpack_spad_valid;
  gaddr_t        [               1:0][UNPACK_GRANULES-1:0] unpack_spad_addr;
  logic          [               1:0][UNPACK_GRANULES-1:0] unpack_spad_gnt;
  logic          [               1:0][UNPACK_GRANULES-1:0] unpack_spad_rvalid;
  granule_t      [               1:0][UNPACK_GRANULES-1:0] unpack_spad_rdata;

  logic          [ PACK_GRANULES-1:0]                      pack_spad_valid;
  logic                                                    pack_spad_we;
  gaddr_t        [ PACK_GRANULES-1:0]                      pack_spad_addr;
  granule_t      [ PACK_GRANULES-1:0]                      pack_spad_wdata;
  logic          [ PACK_GRANULES-1:0]                      pack_spad_gnt;
  logic          [ PACK_GRANULES-1:0]                      pack_spad_rvalid;
  granule_t      [ PACK_GRANULES-1:0]                      pack_spad_rdata;

  logic          [  DMA_GRANULES-1:0]                      dma_spad_valid;
  logic                                                    dma_spad_we;
  gaddr_t        [  DMA_GRANULES-1:0]                      dma_spad_addr;
  granule_t      [  DMA_GRANULES-1:0]                      dma_spad_wdata;
  logic          [  DMA_GRANULES-1:0]                      dma_spad_gnt;
  logic          [  DMA_GRANULES-1:0]                      dma_spad_rvalid;
  granule_t      [  DMA_GRANULES-1:0]                      dma_spad_rdata;
  logic                                                    spad_conflict;

  // operand file
  srf_wr_t       [               1:0][ UNPACK_WR_ROWS-1:0] srf_wr;
  logic          [               1:0]                      srf_step_done;
  logic          [               1:0]                      srf_free;
  logic          [               1:0]                      srf_free_next;
  logic                                                    srf_rd_en;
  logic          [      A_TILE_W-1:0]                      srf_rd_a_tile;
  logic          [     B_BLOCK_W-1:0]                      srf_rd_b_block;
  logic          [       A_ROW_W-1:0]                      srf_rd_a_row;
  logic                                                    srf_rd_ready;
  logic                                                    srf_release;
  operand_t      [          KDIM-1:0][           COLS-1:0] srf_a_tile;
  operand_t      [          ROWS-1:0][           COLS-1:0] srf_b_block;
  operand_t      [          ROWS-1:0][           COLS-1:0] srf_a_elementwise;

  // math pipeline and accumulator
  math_issue_t                                             issue;
  acc_rd_t                                                 math_acc_rd;
  slot_t         [         SLOTS-1:0]                      math_acc_rd_data;
  acc_wr_t                                                 math_acc_wr;
  slot_t         [         SLOTS-1:0]                      math_acc_wr_data;
  acc_rd_t                                                 pack_acc_rd;
  logic                                                    pack_acc_gnt;
  logic                                                    pack_acc_rvalid;
  slot_t         [         SLOTS-1:0]                      pack_acc_rd_data;

  // status signals
  unpack_evt_t   [               1:0]                      unpack_evt;
  logic          [RESULT_COUNT_W-1:0]                      ovf_count;
  logic          [RESULT_COUNT_W-1:0]                      flush_count;
  logic                                                    pack_sat;
  dma_err_t                                                dma_err;
  logic                                                    axi_idle;
  logic          [               1:0][   DMA_GRANULES-1:0] dma_moved;
  math_perf_t                                              math_perf;

  mxu_csr #(
    .ROWS     (ROWS),
    .SPAD_ROWS(SPAD_ROWS),
    .AXI_ID_W (AXI_ID_W)
  ) u_csr (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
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
    .run_o          (run),
    .push_valid_o   (push_valid),
    .push_cmd_o     (push_cmd),
    .push_ack_i     (push_ack),
    .push_refused_i (push_refused),
    .push_reason_i  (push_reason),
    .sem_req_valid_o(sem_req_valid),
    .sem_req_o      (sem_req),
    .sem_ack_i      (sem_ack),
    .sem_refused_i  (sem_refused),
    .sem_value_i    (sem_value),
    .sem_max_i      (sem_max),
    .queue_count_i  (queue_count),
    .queue_room_i   (queue_room),
    .pool_free_i    (pool_free),
    .queues_empty_i (queues_empty),
    .done_valid_i   (done_valid),
    .done_i         (done),
    .engine_busy_i  (eng_busy),
    .sem_wait_i     (eng_sem_wait),
    .axi_idle_i     (axi_idle),
    .unpack_evt_i   (unpack_evt),
    .ovf_count_i    (ovf_count),
    .flush_count_i  (flush_count),
    .pack_sat_i     (pack_sat),
    .dma_err_i      (dma_err),
    .dma_moved_i    (dma_moved),
    .math_perf_i    (math_perf),
    .spad_conflict_i(spad_conflict),
    .irq_o          (irq_o)
  );

  mxu_cmd #(
    .ROWS(ROWS)
  ) u_cmd (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .run_i           (run),
    .push_valid_i    (push_valid),
    .push_cmd_i      (push_cmd),
    .push_ack_o      (push_ack),
    .push_refused_o  (push_refused),
    .push_reason_o   (push_reason),
    .sem_req_valid_i (sem_req_valid),
    .sem_req_i       (sem_req),
    .sem_ack_o       (sem_ack),
    .sem_refused_o   (sem_refused),
    .sem_value_o     (sem_value),
    .sem_max_o       (sem_max),
    .queue_count_o   (queue_count),
    .queue_room_o    (queue_room),
    .pool_free_o     (pool_free),
    .queues_empty_o  (queues_empty),
    .eng_cmd_valid_o (eng_cmd_valid),
    .eng_cmd_o       (eng_cmd),
    .eng_cmd_ready_i (eng_cmd_ready),
    .eng_cmd_start_o (eng_cmd_start),
    .eng_sem_wait_o  (eng_sem_wait),
    .eng_done_valid_i(eng_done_valid),
    .eng_done_i      (eng_done),
    .eng_done_ready_o(eng_done_ready),
    .done_valid_o    (done_valid),
    .done_o          (done)
  );

  mxu_dma #(
    .AXI_ID_W(AXI_ID_W)
  ) u_dma (
    .clk_i        (clk_i),
    .rst_ni       (rst_n),
    .cmd_i        (eng_cmd[ENG_DMA]),
    .cmd_start_i  (eng_cmd_start[ENG_DMA]),
    .cmd_ready_o  (eng_cmd_ready[ENG_DMA]),
    .done_valid_o (eng_done_valid[ENG_DMA]),
    .done_o       (eng_done[ENG_DMA]),
    .done_ready_i (eng_done_ready[ENG_DMA]),
    .busy_o       (eng_busy[ENG_DMA]),
    .spad_valid_o (dma_spad_valid),
    .spad_we_o    (dma_spad_we),
    .spad_addr_o  (dma_spad_addr),
    .spad_wdata_o (dma_spad_wdata),
    .spad_gnt_i   (dma_spad_gnt),
    .spad_rvalid_i(dma_spad_rvalid),
    .spad_rdata_i (dma_spad_rdata),
    .axi_awid_o   (m_axi_awid_o),
    .axi_awaddr_o (m_axi_awaddr_o),
    .axi_awlen_o  (m_axi_awlen_o),
    .axi_awsize_o (m_axi_awsize_o),
    .axi_awburst_o(m_axi_awburst_o),
    .axi_awlock_o (m_axi_awlock_o),
    .axi_awcache_o(m_axi_awcache_o),
    .axi_awprot_o (m_axi_awprot_o),
    .axi_awqos_o  (m_axi_awqos_o),
    .axi_awvalid_o(m_axi_awvalid_o),
    .axi_awready_i(m_axi_awready_i),
    .axi_wdata_o  (m_axi_wdata_o),
    .axi_wstrb_o  (m_axi_wstrb_o),
    .axi_wlast_o  (m_axi_wlast_o),
    .axi_wvalid_o (m_axi_wvalid_o),
    .axi_wready_i (m_axi_wready_i),
    .axi_bid_i    (m_axi_bid_i),
    .axi_bresp_i  (m_axi_bresp_i),
    .axi_bvalid_i (m_axi_bvalid_i),
    .axi_bready_o (m_axi_bready_o),
    .axi_arid_o   (m_axi_arid_o),
    .axi_araddr_o (m_axi_araddr_o),
    .axi_arlen_o  (m_axi_arlen_o),
    .axi_arsize_o (m_axi_arsize_o),
    .axi_arburst_o(m_axi_arburst_o),
    .axi_arlock_o (m_axi_arlock_o),
    .axi_arcache_o(m_axi_arcache_o),
    .axi_arprot_o (m_axi_arprot_o),
    .axi_arqos_o  (m_axi_arqos_o),
    .axi_arvalid_o(m_axi_arvalid_o),
    .axi_arready_i(m_axi_arready_i),
    .axi_rid_i    (m_axi_rid_i),
    .axi_rdata_i  (m_axi_rdata_i),
    .axi_rresp_i  (m_axi_rresp_i),
    .axi_rlast_i  (m_axi_rlast_i),
    .axi_rvalid_i (m_axi_rvalid_i),
    .axi_rready_o (m_axi_rready_o),
    .err_o        (dma_err),
    .axi_idle_o   (axi_idle),
    .moved_o      (dma_moved)
  );

  mxu_spad #(
    .ROWS_PER_BANK(SPAD_ROWS)
  ) u_spad (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .unpack_valid_i (unpack_spad_valid),
    .unpack_addr_i  (unpack_spad_addr),
    .unpack_gnt_o   (unpack_spad_gnt),
    .unpack_rvalid_o(unpack_spad_rvalid),
    .unpack_rdata_o (unpack_spad_rdata),
    .pack_valid_i   (pack_spad_valid),
    .pack_we_i      (pack_spad_we),
    .pack_addr_i    (pack_spad_addr),
    .pack_wdata_i   (pack_spad_wdata),
    .pack_gnt_o     (pack_spad_gnt),
    .pack_rvalid_o  (pack_spad_rvalid),
    .pack_rdata_o   (pack_spad_rdata),
    .dma_valid_i    (dma_spad_valid),
    .dma_we_i       (dma_spad_we),
    .dma_addr_i     (dma_spad_addr),
    .dma_wdata_i    (dma_spad_wdata),
    .dma_gnt_o      (dma_spad_gnt),
    .dma_rvalid_o   (dma_spad_rvalid),
    .dma_rdata_o    (dma_spad_rdata),
    .conflict_o     (spad_conflict)
  );

  mxu_unpack #(
    .ROWS(ROWS)
  ) u_unpack (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .cmd_i          (eng_cmd[ENG_UNPACK_B:ENG_UNPACK_A]),
    .cmd_start_i    (eng_cmd_start[ENG_UNPACK_B:ENG_UNPACK_A]),
    .cmd_ready_o    (eng_cmd_ready[ENG_UNPACK_B:ENG_UNPACK_A]),
    .done_valid_o   (eng_done_valid[ENG_UNPACK_B:ENG_UNPACK_A]),
    .done_o         (eng_done[ENG_UNPACK_B:ENG_UNPACK_A]),
    .done_ready_i   (eng_done_ready[ENG_UNPACK_B:ENG_UNPACK_A]),
    .busy_o         (eng_busy[ENG_UNPACK_B:ENG_UNPACK_A]),
    .spad_valid_o   (unpack_spad_valid),
    .spad_addr_o    (unpack_spad_addr),
    .spad_gnt_i     (unpack_spad_gnt),
    .spad_rvalid_i  (unpack_spad_rvalid),
    .spad_rdata_i   (unpack_spad_rdata),
    .srf_wr_o       (srf_wr),
    .srf_step_done_o(srf_step_done),
    .srf_free_i     (srf_free),
    .srf_free_next_i(srf_free_next),
    .evt_o          (unpack_evt)
  );

  mxu_srcrf #(
    .ROWS(ROWS)
  ) u_srcrf (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .a_wr_i         (srf_wr[0]),
    .b_wr_i         (srf_wr[1]),
    .a_step_done_i  (srf_step_done[0]),
    .b_step_done_i  (srf_step_done[1]),
    .a_free_o       (srf_free[0]),
    .b_free_o       (srf_free[1]),
    .a_free_next_o  (srf_free_next[0]),
    .b_free_next_o  (srf_free_next[1]),
    .rd_en_i        (srf_rd_en),
    .rd_a_tile_i    (srf_rd_a_tile),
    .rd_b_block_i   (srf_rd_b_block),
    .rd_a_row_i     (srf_rd_a_row),
    .rd_ready_o     (srf_rd_ready),
    .release_i      (srf_release),
    .a_tile_o       (srf_a_tile),
    .b_block_o      (srf_b_block),
    .a_elementwise_o(srf_a_elementwise)
  );

  mxu_seq #(
    .ROWS(ROWS)
  ) u_seq (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .cmd_i           (eng_cmd[ENG_MATH]),
    .cmd_start_i     (eng_cmd_start[ENG_MATH]),
    .cmd_ready_o     (eng_cmd_ready[ENG_MATH]),
    .done_valid_o    (eng_done_valid[ENG_MATH]),
    .done_o          (eng_done[ENG_MATH]),
    .done_ready_i    (eng_done_ready[ENG_MATH]),
    .busy_o          (eng_busy[ENG_MATH]),
    .srf_rd_en_o     (srf_rd_en),
    .srf_rd_a_tile_o (srf_rd_a_tile),
    .srf_rd_b_block_o(srf_rd_b_block),
    .srf_rd_a_row_o  (srf_rd_a_row),
    .srf_rd_ready_i  (srf_rd_ready),
    .srf_release_o   (srf_release),
    .issue_o         (issue),
    .acc_wr_i        (math_acc_wr),
    .perf_o          (math_perf)
  );

  mxu_math_array #(
    .ROWS(ROWS)
  ) u_math_array (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .issue_i        (issue),
    .a_tile_i       (srf_a_tile),
    .b_block_i      (srf_b_block),
    .a_elementwise_i(srf_a_elementwise),
    .acc_rd_o       (math_acc_rd),
    .acc_rd_data_i  (math_acc_rd_data),
    .acc_wr_o       (math_acc_wr),
    .acc_wr_data_o  (math_acc_wr_data),
    .ovf_count_o    (ovf_count),
    .flush_count_o  (flush_count)
  );

  mxu_acc #(
    .ROWS(ROWS)
  ) u_acc (
    .clk_i         (clk_i),
    .rst_ni        (rst_n),
    .math_rd_i     (math_acc_rd),
    .math_rd_data_o(math_acc_rd_data),
    .math_wr_i     (math_acc_wr),
    .math_wr_data_i(math_acc_wr_data),
    .pack_rd_i     (pack_acc_rd),
    .pack_rd_gnt_o (pack_acc_gnt),
    .pack_rvalid_o (pack_acc_rvalid),
    .pack_rd_data_o(pack_acc_rd_data)
  );

  mxu_pack #(
    .ROWS(ROWS)
  ) u_pack (
    .clk_i        (clk_i),
    .rst_ni       (rst_n),
    .cmd_i        (eng_cmd[ENG_PACK]),
    .cmd_start_i  (eng_cmd_start[ENG_PACK]),
    .cmd_ready_o  (eng_cmd_ready[ENG_PACK]),
    .done_valid_o (eng_done_valid[ENG_PACK]),
    .done_o       (eng_done[ENG_PACK]),
    .done_ready_i (eng_done_ready[ENG_PACK]),
    .busy_o       (eng_busy[ENG_PACK]),
    .acc_rd_o     (pack_acc_rd),
    .acc_gnt_i    (pack_acc_gnt),
    .acc_rvalid_i (pack_acc_rvalid),
    .acc_rd_data_i(pack_acc_rd_data),
    .spad_valid_o (pack_spad_valid),
    .spad_we_o    (pack_spad_we),
    .spad_addr_o  (pack_spad_addr),
    .spad_wdata_o (pack_spad_wdata),
    .spad_gnt_i   (pack_spad_gnt),
    .spad_rvalid_i(pack_spad_rvalid),
    .spad_rdata_i (pack_spad_rdata),
    .sat_o        (pack_sat)
  );

  // every engine's command handshake
  `MXU_ASSERT_RST(top_start_needs_valid, rst_n, (eng_cmd_start & ~eng_cmd_valid) == '0)
  `MXU_ASSERT_RST(top_start_needs_ready, rst_n, (eng_cmd_start & ~eng_cmd_ready) == '0)

endmodule
