`include "mxu_assert.svh"

module mxu_pack_ring
  import mxu_pkg::*;
  import mxu_pack_pkg::*;
#(
  parameter  int unsigned ROWS  = 8,
  localparam int unsigned SLOTS = ROWS * COLS,
  localparam int unsigned LANES = PACK_LANES
) (
  input logic clk_i,
  input logic rst_ni,

  // accumulator read data
  input logic              acc_rvalid_i,
  input slot_t [SLOTS-1:0] acc_rd_data_i,

  // beat generator
  input pack_ring_sel_t ring_sel_i,
  input logic           pipe_en_i,

  // conversion lanes
  output slot_t [LANES-1:0] slot_o,

  output logic [PACK_RING_IDX_W-1:0] land_ptr_o
);

  localparam int unsigned BEAT_ROWS = PACK_BEAT_ROWS;
  localparam int unsigned PAIR_ROWS = (ROWS < BEAT_ROWS / 2) ? ROWS : BEAT_ROWS / 2;
  localparam int unsigned SINGLE_ROWS = (ROWS < BEAT_ROWS) ? ROWS : BEAT_ROWS;
  localparam logic [2:0] PAIR_ROWS_LOG = 3'($clog2(PAIR_ROWS));
  localparam logic [2:0] SINGLE_ROWS_LOG = 3'($clog2(SINGLE_ROWS));
  localparam int unsigned RING = PACK_RING;
  localparam int unsigned RING_IDX_W = PACK_RING_IDX_W;

  // block ring
  slot_t [      RING-1:0][SLOTS-1:0] ring_q;
  logic  [RING_IDX_W-1:0]            ring_land_ptr_q;
  logic  [           2:0]            bg_rows_log;
  slot_t [     LANES-1:0]            bg_slot;

  // first pipeline stage
  logic                              pipe_en;
  slot_t [     LANES-1:0]            p0_slot_q;

  always_ff @(posedge clk_i) begin
    if (acc_rvalid_i) begin
      ring_q[ring_land_ptr_q] <= acc_rd_data_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_land_ptr_q <= '0;
    end else if (acc_rvalid_i) begin
      ring_land_ptr_q <= ring_land_ptr_q + 1'b1;
    end
  end

  // lane select
  assign bg_rows_log = ring_sel_i.pair ? PAIR_ROWS_LOG : SINGLE_ROWS_LOG;

  always_comb begin
    logic        [           1:0] block;
    logic        [           2:0] row;
    logic        [RING_IDX_W-1:0] entry;
    logic                         landing;
    int unsigned                  slot;

    for (int unsigned br = 0; br < BEAT_ROWS; br++) begin
      block   = ring_sel_i.pair ? 2'(br % 2) : 2'd0;
      row     = ring_sel_i.pair ? 3'(br >> 1) : 3'(br);

      // a landing block is read from the accumulator port, because waiting for the ring write
      // would cost dense outputs a cycle. only its first beat is selected
      entry   = ring_sel_i.read + block;
      landing = acc_rvalid_i && (entry == ring_land_ptr_q);
      for (int unsigned j = 0; j < COLS; j++) begin
        slot               = ((32'(ring_sel_i.beat) << bg_rows_log) + 32'(row)) * COLS + j;
        bg_slot[br*COLS+j] = landing ? acc_rd_data_i[32'(row)*COLS+j] : ring_q[entry][slot];
      end
    end
  end

  // first slot register
  assign pipe_en = pipe_en_i;

  always_ff @(posedge clk_i) begin
    if (pipe_en) begin
      p0_slot_q <= bg_slot;
    end
  end

  assign slot_o     = p0_slot_q;
  assign land_ptr_o = ring_land_ptr_q;

  // ring checks
  `MXU_ASSERT_KNOWN(pack_ring_known, {ring_land_ptr_q, pipe_en_i})

endmodule
