`include "mxu_assert.svh"

module mxu_pack
  import mxu_pkg::*;
  import mxu_pack_pkg::*;
#(
  parameter  int unsigned ROWS  = 8,
  localparam int unsigned SLOTS = ROWS * COLS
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

  // accumulator read port
  output acc_rd_t             acc_rd_o,
  input  logic                acc_gnt_i,
  input  logic                acc_rvalid_i,
  input  slot_t   [SLOTS-1:0] acc_rd_data_i,

  // scratchpad port
  output logic     [PACK_GRANULES-1:0] spad_valid_o,
  output logic                         spad_we_o,
  output gaddr_t   [PACK_GRANULES-1:0] spad_addr_o,
  output granule_t [PACK_GRANULES-1:0] spad_wdata_o,
  input  logic     [PACK_GRANULES-1:0] spad_gnt_i,
  input  logic     [PACK_GRANULES-1:0] spad_rvalid_i,
  input  granule_t [PACK_GRANULES-1:0] spad_rdata_i,

  output logic sat_o
);

  localparam int unsigned LANES = PACK_LANES;

  pack_ring_sel_t                             ring_sel;
  logic           [PACK_RING_IDX_W-1:0]       land_ptr;
  pack_en_t                                   pipe_en;
  logic                                       last_done;
  pack_scale_t    [          LANES-1:0]       lane_scale;
  logic           [ PACK_BEAT_ROWS-1:0]       lane_valid;
  slot_t          [          LANES-1:0]       lane_slot;
  acc_fmt_e                                   lane_slot_fmt;
  out_fmt_e                                   lane_out_fmt;
  logic                                       lane_relu;
  logic                                       lane_stochastic;
  sr_seed_t                                   lane_reseed;
  logic           [          LANES-1:0][31:0] lane_result;
  logic           [          LANES-1:0]       lane_sat;
  logic                                       stage_valid;
  pack_write_t                                stage;

  // control and first stage
  mxu_pack_ctrl #(
    .ROWS(ROWS)
  ) u_ctrl (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .cmd_i        (cmd_i),
    .cmd_start_i  (cmd_start_i),
    .cmd_ready_o  (cmd_ready_o),
    .done_valid_o (done_valid_o),
    .done_o       (done_o),
    .done_ready_i (done_ready_i),
    .busy_o       (busy_o),
    .acc_rd_o     (acc_rd_o),
    .acc_gnt_i    (acc_gnt_i),
    .acc_rvalid_i (acc_rvalid_i),
    .spad_rvalid_i(spad_rvalid_i),
    .spad_rdata_i (spad_rdata_i),
    .pipe_en_i    (pipe_en.ctrl),
    .last_done_i  (last_done),
    .ring_sel_o   (ring_sel),
    .lane_valid_o (lane_valid),
    .slot_fmt_o   (lane_slot_fmt),
    .out_fmt_o    (lane_out_fmt),
    .relu_o       (lane_relu),
    .scale_o      (lane_scale),
    .stochastic_o (lane_stochastic),
    .reseed_o     (lane_reseed),
    .stage_valid_o(stage_valid),
    .stage_o      (stage)
  );

  // block ring and lane select
  mxu_pack_ring #(
    .ROWS(ROWS)
  ) u_ring (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .acc_rvalid_i (acc_rvalid_i),
    .acc_rd_data_i(acc_rd_data_i),
    .ring_sel_i   (ring_sel),
    .pipe_en_i    (pipe_en.ring),
    .slot_o       (lane_slot),
    .land_ptr_o   (land_ptr)
  );

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    mxu_pack_conv u_conv (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .en_i        (pipe_en.lanes[l/PACK_EN_LANE_GROUP]),
      .valid_i     (lane_valid[l/COLS]),
      .slot_i      (lane_slot[l]),
      .slot_fmt_i  (lane_slot_fmt),
      .out_fmt_i   (lane_out_fmt),
      .relu_i      (lane_relu),
      .multiplier_i(lane_scale[l].multiplier),
      .shift_i     (lane_scale[l].shift),
      .key_i       (sr_lane_key(SR_PACK_KEY_STEP, l)),
      .stochastic_i(lane_stochastic),
      .reseed_i    (lane_reseed),
      .result_o    (lane_result[l]),
      .sat_o       (lane_sat[l])
    );
  end

  // packing and write queue
  mxu_pack_wq u_wq (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .stage_valid_i(stage_valid),
    .stage_i      (stage),
    .result_i     (lane_result),
    .lane_sat_i   (lane_sat),
    .pipe_en_o    (pipe_en),
    .last_done_o  (last_done),
    .sat_o        (sat_o),
    .spad_valid_o (spad_valid_o),
    .spad_we_o    (spad_we_o),
    .spad_addr_o  (spad_addr_o),
    .spad_wdata_o (spad_wdata_o),
    .spad_gnt_i   (spad_gnt_i)
  );

  // output checks
  `MXU_ASSERT_KNOWN(pack_ctrl_known, {spad_valid_o, acc_rd_o.valid, done_valid_o, cmd_ready_o})

`ifndef SYNTHESIS
  // blocks landed in the ring and not yet taken, counted from the accumulator returns and
  // the moves of the control's read pointer
  localparam int unsigned RING_CNT_W = $clog2(PACK_RING + 1);

  logic [PACK_RING_IDX_W-1:0] read_ptr_q;
  logic [PACK_RING_IDX_W-1:0] taken;
  logic [     RING_CNT_W-1:0] landed_q;
  logic [     RING_CNT_W-1:0] landed;

  assign taken  = ring_sel.read - read_ptr_q;
  assign landed = landed_q - RING_CNT_W'(taken);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_ptr_q <= '0;
      landed_q   <= '0;
    end else begin
      read_ptr_q <= ring_sel.read;
      landed_q   <= landed + RING_CNT_W'(acc_rvalid_i);
    end
  end

  `MXU_ASSERT(pack_ring_landed_bound, landed <= RING_CNT_W'(PACK_RING))
  `MXU_ASSERT(pack_ring_landed, (land_ptr - ring_sel.read) == PACK_RING_IDX_W'(landed))
`endif

endmodule
