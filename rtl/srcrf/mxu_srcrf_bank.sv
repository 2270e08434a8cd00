`include "mxu_assert.svh"

module mxu_srcrf_bank
  import mxu_pkg::*;
#(
  parameter  int unsigned ROWS    = 8,
  parameter  int unsigned A_TILE_COUNT   = A_TILES,
  parameter  int unsigned ELEMENT_W = $bits(operand_t),
  localparam int unsigned TILE_W  = $clog2(A_TILES),
  localparam int unsigned BLOCK_W = $clog2(B_BLOCKS)
) (
  input logic clk_i,
  input logic rst_ni,

  // write enables and shared data
  input logic [A_TILE_COUNT-1:0][KDIM-1:0][     COLS-1:0] a_we_i,
  input logic [        KDIM-1:0][COLS-1:0][ELEMENT_W-1:0] a_wdata_i,
  input logic [    B_BLOCKS-1:0][ROWS-1:0]                b_we_i,
  input logic [        ROWS-1:0][COLS-1:0][ELEMENT_W-1:0] b_wdata_i,

  // read selection
  input  logic [ TILE_W-1:0]                          rd_a_tile_i,
  input  logic [BLOCK_W-1:0]                          rd_b_block_i,
  output logic [   KDIM-1:0][COLS-1:0][ELEMENT_W-1:0] a_tile_o,
  output logic [   ROWS-1:0][COLS-1:0][ELEMENT_W-1:0] b_block_o
);

  typedef logic [ELEMENT_W-1:0] element_t;

  // operand storage, flops without reset
  element_t [A_TILE_COUNT-1:0][KDIM-1:0][COLS-1:0] a_q;
  element_t [    B_BLOCKS-1:0][ROWS-1:0][COLS-1:0] b_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned t = 0; t < A_TILE_COUNT; t++) begin
      for (int unsigned k = 0; k < KDIM; k++) begin
        for (int unsigned j = 0; j < COLS; j++) begin
          if (a_we_i[t][k][j]) begin
            a_q[t][k][j] <= a_wdata_i[k][j];
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned b = 0; b < B_BLOCKS; b++) begin
      for (int unsigned i = 0; i < ROWS; i++) begin
        if (b_we_i[b][i]) begin
          b_q[b][i] <= b_wdata_i[i];
        end
      end
    end
  end

  // and-or read multiplexers
  typedef element_t [KDIM-1:0][COLS-1:0] a_tile_t;
  typedef element_t [ROWS-1:0][COLS-1:0] b_block_t;

  localparam int unsigned A_TILE_BITS = $bits(a_tile_o);
  localparam int unsigned B_BLOCK_BITS = $bits(b_block_o);

  logic [ A_TILE_BITS-1:0] a_tile;
  logic [B_BLOCK_BITS-1:0] b_block;

  always_comb begin
    a_tile = '0;
    for (int unsigned t = 0; t < A_TILE_COUNT; t++) begin
      a_tile |= A_TILE_BITS'(a_q[t]) & {A_TILE_BITS{rd_a_tile_i == TILE_W'(t)}};
    end
    b_block = '0;
    for (int unsigned b = 0; b < B_BLOCKS; b++) begin
      b_block |= B_BLOCK_BITS'(b_q[b]) & {B_BLOCK_BITS{rd_b_block_i == BLOCK_W'(b)}};
    end
  end

  assign a_tile_o  = a_tile_t'(a_tile);
  assign b_block_o = b_block_t'(b_block);

  `MXU_ASSERT_KNOWN(srcrf_bank_we_known, {a_we_i, b_we_i})

endmodule
