`include "mxu_assert.svh"

module mxu_dma
  import mxu_pkg::*;
  import mxu_dma_pkg::*;
#(
  parameter int unsigned AXI_ID_W = 4
) (
  input logic clk_i,
  input logic rst_ni,

  // command handshake
  input  cmd_t  cmd_i,
  input  logic  cmd_start_i,
  output logic  cmd_ready_o,
  output logic  done_valid_o,
  output done_t done_o,
  input  logic  done_ready_i,
  output logic  busy_o,

  // scratchpad requester
  output logic     [DMA_GRANULES-1:0] spad_valid_o,
  output logic                        spad_we_o,
  output gaddr_t   [DMA_GRANULES-1:0] spad_addr_o,
  output granule_t [DMA_GRANULES-1:0] spad_wdata_o,
  input  logic     [DMA_GRANULES-1:0] spad_gnt_i,
  input  logic     [DMA_GRANULES-1:0] spad_rvalid_i,
  input  granule_t [DMA_GRANULES-1:0] spad_rdata_i,

  // axi4 manager
  output logic [  AXI_ID_W-1:0] axi_awid_o,
  output logic [AXI_ADDR_W-1:0] axi_awaddr_o,
  output logic [           7:0] axi_awlen_o,
  output logic [           2:0] axi_awsize_o,
  output logic [           1:0] axi_awburst_o,
  output logic                  axi_awlock_o,
  output logic [           3:0] axi_awcache_o,
  output logic [           2:0] axi_awprot_o,
  output logic [           3:0] axi_awqos_o,
  output logic                  axi_awvalid_o,
  input  logic                  axi_awready_i,
  output logic [AXI_DATA_W-1:0] axi_wdata_o,
  output logic [AXI_STRB_W-1:0] axi_wstrb_o,
  output logic                  axi_wlast_o,
  output logic                  axi_wvalid_o,
  input  logic                  axi_wready_i,
  input  logic [  AXI_ID_W-1:0] axi_bid_i,
  input  logic [           1:0] axi_bresp_i,
  input  logic                  axi_bvalid_i,
  output logic                  axi_bready_o,
  output logic [  AXI_ID_W-1:0] axi_arid_o,
  output logic [AXI_ADDR_W-1:0] axi_araddr_o,
  output logic [           7:0] axi_arlen_o,
  output logic [           2:0] axi_arsize_o,
  output logic [           1:0] axi_arburst_o,
  output logic                  axi_arlock_o,
  output logic [           3:0] axi_arcache_o,
  output logic [           2:0] axi_arprot_o,
  output logic [           3:0] axi_arqos_o,
  output logic                  axi_arvalid_o,
  input  logic                  axi_arready_i,
  input  logic [  AXI_ID_W-1:0] axi_rid_i,
  input  logic [AXI_DATA_W-1:0] axi_rdata_i,
  input  logic [           1:0] axi_rresp_i,
  input  logic                  axi_rlast_i,
  input  logic                  axi_rvalid_i,
  output logic                  axi_rready_o,

  // status outputs
  output dma_err_t                         err_o,
  output logic                             axi_idle_o,
  output logic     [1:0][DMA_GRANULES-1:0] moved_o
);

  localparam logic [2:0] AXI_SIZE_BEAT = 3'($clog2(AXI_BEAT_BYTES));
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [3:0] AXI_CACHE_MODIFIABLE_BUFFERABLE = 4'b0011;

  if (AXI_BEAT_BYTES != DMA_GRANULES * GRANULE_BYTES) begin : g_bad_beat
    $error("mxu_dma: an axi beat must be the two granules of the dma requester port");
  end

  // command tracking
  dma_cmd_t     cmd;
  // verilator lint_off UNUSEDSIGNAL
  dma_spec_t    spec;  // reserved bits ignored
  // verilator lint_on UNUSEDSIGNAL
  dma_cmd_idx_t cmd_idx;
  logic         track_room;
  logic         rd_split_idle;
  logic         wr_split_idle;
  logic         rd_start;
  logic         wr_start;
  logic         rd_push;
  logic         wr_push;
  dma_burst_t   rd_burst;
  dma_burst_t   wr_burst;
  logic         rd_full;
  logic         rd_empty;
  logic         wr_full;
  logic         wr_empty;
  dma_cmd_evt_t rd_done;
  dma_cmd_evt_t wr_done;
  dma_fail_t    rd_fail;
  dma_fail_t    wr_fail;

  assign cmd         = dma_cmd_t'(cmd_i);
  assign spec        = dma_spec_t'(cmd.head.spec);
  assign rd_start    = cmd_start_i && !spec.dir_store;
  assign wr_start    = cmd_start_i && spec.dir_store;
  assign cmd_ready_o = track_room && (spec.dir_store ? wr_split_idle : rd_split_idle);

  mxu_dma_track u_track (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .start_i     (cmd_start_i),
    .head_i      (cmd.head),
    .idx_o       (cmd_idx),
    .room_o      (track_room),
    .busy_o      (busy_o),
    .rd_done_i   (rd_done),
    .wr_done_i   (wr_done),
    .rd_fail_i   (rd_fail),
    .wr_fail_i   (wr_fail),
    .done_valid_o(done_valid_o),
    .done_o      (done_o),
    .done_ready_i(done_ready_i),
    .err_o       (err_o)
  );

  mxu_dma_split u_rd_split (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .cmd_i    (cmd),
    .start_i  (rd_start),
    .cmd_idx_i(cmd_idx),
    .idle_o   (rd_split_idle),
    .full_i   (rd_full),
    .push_o   (rd_push),
    .burst_o  (rd_burst)
  );

  mxu_dma_split u_wr_split (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .cmd_i    (cmd),
    .start_i  (wr_start),
    .cmd_idx_i(cmd_idx),
    .idle_o   (wr_split_idle),
    .full_i   (wr_full),
    .push_o   (wr_push),
    .burst_o  (wr_burst)
  );

  // shared scratchpad port
  logic   [DMA_GRANULES-1:0] rd_spad_valid;
  gaddr_t [DMA_GRANULES-1:0] rd_spad_addr;
  logic   [DMA_GRANULES-1:0] rd_spad_gnt;
  logic   [DMA_GRANULES-1:0] wr_spad_valid;
  gaddr_t [DMA_GRANULES-1:0] wr_spad_addr;
  logic   [DMA_GRANULES-1:0] wr_spad_gnt;
  logic                      rd_port_req;
  logic                      wr_port_req;
  logic                      rd_port_sel;
  logic                      wr_port_sel;
  logic                      rd_turn_q;
  logic                      sel_served;

  // load and store port select
  assign rd_port_req  = (rd_spad_valid != '0);
  assign wr_port_req  = (wr_spad_valid != '0);
  assign rd_port_sel  = rd_port_req && (!wr_port_req || rd_turn_q);
  assign wr_port_sel  = wr_port_req && !rd_port_sel;

  assign spad_valid_o = rd_port_sel ? rd_spad_valid : (wr_port_sel ? wr_spad_valid : '0);
  assign spad_we_o    = rd_port_sel;
  assign spad_addr_o  = rd_port_sel ? rd_spad_addr : wr_spad_addr;
  assign rd_spad_gnt  = rd_port_sel ? spad_gnt_i : '0;
  assign wr_spad_gnt  = wr_port_sel ? spad_gnt_i : '0;

  // keep the turn until the beat is granted. a beat withdrawn every other cycle can still
  // miss a bank's round robin while other traffic lasts
  assign sel_served   = (spad_valid_o & ~spad_gnt_i) == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_turn_q <= 1'b0;
    end else if (rd_port_req && wr_port_req && sel_served) begin
      rd_turn_q <= !rd_turn_q;
    end else if (!sel_served) begin
      rd_turn_q <= rd_port_sel;
    end
  end

  // load path
  logic [  AXI_ADDR_W-1:0] araddr;
  logic [             7:0] arlen;
  logic                    arvalid;
  logic                    rready;

  logic [DMA_GRANULES-1:0] rd_moved;

  mxu_dma_rd u_rd (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_i      (rd_push),
    .burst_i     (rd_burst),
    .full_o      (rd_full),
    .empty_o     (rd_empty),
    .arvalid_o   (arvalid),
    .araddr_o    (araddr),
    .arlen_o     (arlen),
    .arready_i   (axi_arready_i),
    .rdata_i     (axi_rdata_i),
    .rresp_i     (axi_rresp_i),
    .rlast_i     (axi_rlast_i),
    .rvalid_i    (axi_rvalid_i),
    .rready_o    (rready),
    .spad_valid_o(rd_spad_valid),
    .spad_addr_o (rd_spad_addr),
    .spad_wdata_o(spad_wdata_o),
    .spad_gnt_i  (rd_spad_gnt),
    .done_o      (rd_done),
    .fail_o      (rd_fail),
    .moved_o     (rd_moved)
  );

  // store path
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [           7:0] awlen;
  logic                  awvalid;
  logic                  wvalid;
  logic                  wlast;
  logic                  bready;

  mxu_dma_wr u_wr (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .push_i       (wr_push),
    .burst_i      (wr_burst),
    .full_o       (wr_full),
    .empty_o      (wr_empty),
    .awvalid_o    (awvalid),
    .awaddr_o     (awaddr),
    .awlen_o      (awlen),
    .awready_i    (axi_awready_i),
    .wdata_o      (axi_wdata_o),
    .wstrb_o      (axi_wstrb_o),
    .wlast_o      (wlast),
    .wvalid_o     (wvalid),
    .wready_i     (axi_wready_i),
    .bresp_i      (axi_bresp_i),
    .bvalid_i     (axi_bvalid_i),
    .bready_o     (bready),
    .spad_valid_o (wr_spad_valid),
    .spad_addr_o  (wr_spad_addr),
    .spad_gnt_i   (wr_spad_gnt),
    .spad_rvalid_i(spad_rvalid_i),
    .spad_rdata_i (spad_rdata_i),
    .done_o       (wr_done),
    .fail_o       (wr_fail)
  );

  // axi ports
  assign axi_arid_o    = '0;
  assign axi_araddr_o  = araddr;
  assign axi_arlen_o   = arlen;
  assign axi_arsize_o  = AXI_SIZE_BEAT;
  assign axi_arburst_o = AXI_BURST_INCR;
  assign axi_arlock_o  = 1'b0;
  assign axi_arcache_o = AXI_CACHE_MODIFIABLE_BUFFERABLE;
  assign axi_arprot_o  = '0;
  assign axi_arqos_o   = '0;
  assign axi_arvalid_o = arvalid;
  assign axi_rready_o  = rready;

  assign axi_awid_o    = '0;
  assign axi_awaddr_o  = awaddr;
  assign axi_awlen_o   = awlen;
  assign axi_awsize_o  = AXI_SIZE_BEAT;
  assign axi_awburst_o = AXI_BURST_INCR;
  assign axi_awlock_o  = 1'b0;
  assign axi_awcache_o = AXI_CACHE_MODIFIABLE_BUFFERABLE;
  assign axi_awprot_o  = '0;
  assign axi_awqos_o   = '0;
  assign axi_awvalid_o = awvalid;
  assign axi_wvalid_o  = wvalid;
  assign axi_wlast_o   = wlast;
  assign axi_bready_o  = bready;

  // status outputs
  logic [1:0][DMA_GRANULES-1:0] moved_d;
  logic [1:0][DMA_GRANULES-1:0] moved_q;

  assign axi_idle_o = rd_split_idle && wr_split_idle && rd_empty && wr_empty;

  // registered moved granules
  always_comb begin
    moved_d[0] = rd_moved;
    for (int unsigned g = 0; g < DMA_GRANULES; g++) begin
      moved_d[1][g] = wvalid && axi_wready_i && (axi_wstrb_o[g*GRANULE_BYTES+:GRANULE_BYTES] != '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      moved_q <= '0;
    end else begin
      moved_q <= moved_d;
    end
  end

  assign moved_o = moved_q;

  // requester rules
  `MXU_ASSERT(
      dma_spad_two_banks,
      (spad_valid_o == '1) |-> (spad_addr_o[0][SPAD_BANK_W-1:0] != spad_addr_o[1][SPAD_BANK_W-1:0]))
  `MXU_ASSERT(dma_spad_gnt_requested, (spad_gnt_i & ~spad_valid_o) == '0)
  `MXU_ASSERT(dma_start_ready, cmd_start_i |-> cmd_ready_o)
  `MXU_ASSERT(dma_start_load_idle, rd_start |-> rd_split_idle)
  `MXU_ASSERT(dma_start_store_idle, wr_start |-> wr_split_idle)

  // port sharing checks
  `MXU_ASSERT(dma_port_rd_held, (rd_port_req && !rd_port_sel) |=> (rd_port_req && $stable
                                ({rd_spad_valid, rd_spad_addr, spad_wdata_o})))
  `MXU_ASSERT(dma_port_wr_held, (wr_port_req && !wr_port_sel) |=> (wr_port_req && $stable
                                ({wr_spad_valid, wr_spad_addr})))
  `MXU_ASSERT(dma_port_rd_served, (rd_port_req && !rd_port_sel) |-> ##[1:4] rd_port_sel)
  `MXU_ASSERT(dma_port_wr_served, (wr_port_req && !wr_port_sel) |-> ##[1:4] wr_port_sel)
  `MXU_ASSERT(dma_port_turn_kept,
              (rd_port_req && wr_port_req && !sel_served) |=> (rd_port_sel == $past(rd_port_sel)))
  `MXU_ASSERT(dma_done_two_commands,
              (rd_done.valid && wr_done.valid) |-> (rd_done.cmd != wr_done.cmd))

`ifndef SYNTHESIS
  // axi rules, checked on the ports only
  localparam int unsigned OUTSTANDING_W = $clog2(AXI_MAX_OUTSTANDING) + 2;

  logic                     ar_handshake;
  logic                     r_last_handshake;
  logic                     aw_handshake;
  logic                     b_handshake;
  logic [OUTSTANDING_W-1:0] rd_outstanding_q;
  logic [OUTSTANDING_W-1:0] wr_outstanding_q;

  assign ar_handshake     = arvalid && axi_arready_i;
  assign r_last_handshake = axi_rvalid_i && rready && axi_rlast_i;
  assign aw_handshake     = awvalid && axi_awready_i;
  assign b_handshake      = axi_bvalid_i && bready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_outstanding_q <= '0;
      wr_outstanding_q <= '0;
    end else begin
      rd_outstanding_q <= rd_outstanding_q + OUTSTANDING_W'(ar_handshake)
                          - OUTSTANDING_W'(r_last_handshake);
      wr_outstanding_q <= wr_outstanding_q + OUTSTANDING_W'(aw_handshake)
                          - OUTSTANDING_W'(b_handshake);
    end
  end

  `MXU_ASSERT(dma_axi_rd_outstanding, rd_outstanding_q <= OUTSTANDING_W'(AXI_MAX_OUTSTANDING))
  `MXU_ASSERT(dma_axi_wr_outstanding, wr_outstanding_q <= OUTSTANDING_W'(AXI_MAX_OUTSTANDING))
  `MXU_ASSERT(dma_axi_r_expected, (axi_rvalid_i && rready) |-> (rd_outstanding_q != '0))
  `MXU_ASSERT(dma_axi_b_expected, b_handshake |-> (wr_outstanding_q != '0))
  `MXU_ASSERT(dma_axi_rid, (axi_rvalid_i && rready) |-> (axi_rid_i == '0))
  `MXU_ASSERT(dma_axi_bid, b_handshake |-> (axi_bid_i == '0))
  `MXU_ASSERT(
      dma_axi_ar_page,
      arvalid |-> ((32'(araddr[11:DMA_BEAT_OFFSET_W]) + 32'(arlen)) < (DMA_PAGE_BYTES / AXI_BEAT_BYTES)))
  `MXU_ASSERT(
      dma_axi_aw_page,
      awvalid |-> ((32'(awaddr[11:DMA_BEAT_OFFSET_W]) + 32'(awlen)) < (DMA_PAGE_BYTES / AXI_BEAT_BYTES)))
  `MXU_ASSERT(dma_axi_ar_len, arvalid |-> (arlen < 8'(AXI_MAX_BEATS)))
  `MXU_ASSERT(dma_axi_aw_len, awvalid |-> (awlen < 8'(AXI_MAX_BEATS)))
  `MXU_ASSERT(dma_axi_ready_known, !$isunknown({axi_arready_i, axi_awready_i, axi_wready_i}))

  `MXU_ASSERT(dma_axi_ar_stable, (arvalid && !axi_arready_i) |=> (arvalid && $stable
                                 ({araddr, arlen})))
  `MXU_ASSERT(dma_axi_aw_stable, (awvalid && !axi_awready_i) |=> (awvalid && $stable
                                 ({awaddr, awlen})))
  `MXU_ASSERT(dma_axi_w_stable, (wvalid && !axi_wready_i) |=> (wvalid && $stable
                                ({axi_wdata_o, axi_wstrb_o, wlast})))
  `MXU_ASSERT(dma_done_stable, (done_valid_o && !done_ready_i) |=> (done_valid_o && $stable(done_o)
                               ))
`endif

endmodule
