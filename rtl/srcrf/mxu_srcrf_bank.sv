`include "mxu_assert.svh"

module mxu_srcrf_bank
  import mxu_pkg::*;
#(
  parameter int unsigned ROWS = 8,
  localparam int unsigned TILE_W = $clog2(A_TILES),
  localparam int unsigned BLOCK_W = $clog2(B_BLOCKS)
) (
  input logic clk_i,
  input logic rst_ni,

  // writes, one enable per A element and per B row
  input logic     [ A_TILES-1:0][KDIM-1:0][COLS-1:0] a_we_i,
  input operand_t [ A_TILES-1:0][KDIM-1:0][COLS-1:0] a_wdata_i,
  input logic     [B_BLOCKS-1:0][ROWS-1:0]           b_we_i,
  input operand_t [B_BLOCKS-1:0][ROWS-1:0][COLS-1:0] b_wdata_i,

  // read selection
  input  logic     [ TILE_W-1:0]           rd_a_tile_i,
  input  logic     [BLOCK_W-1:0]           rd_b_block_i,
  output operand_t [   KDIM-1:0][COLS-1:0] a_tile_o,
  output operand_t [   ROWS-1:0][COLS-1:0] b_block_o
);

  // operand storage, flops without reset
  operand_t [ A_TILES-1:0][KDIM-1:0][COLS-1:0] a_q;
  operand_t [B_BLOCKS-1:0][ROWS-1:0][COLS-1:0] b_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned t = 0; t < A_TILES; t++) begin
      for (int unsigned k = 0; k < KDIM; k++) begin
        for (int unsigned j = 0; j < COLS; j++) begin
          if (a_we_i[t][k][j]) begin
            a_q[t][k][j] <= a_wdata_i[t][k][j];
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned b = 0; b < B_BLOCKS; b++) begin
      for (int unsigned i = 0; i < ROWS; i++) begin
        if (b_we_i[b][i]) begin
          b_q[b][i] <= b_wdata_i[b][i];
        end
      end
    end
  end

  assign a_tile_o  = a_q[rd_a_tile_i];
  assign b_block_o = b_q[rd_b_block_i];

  `MXU_ASSERT_KNOWN(srcrf_bank_we_known, {a_we_i, b_we_i})

endmodule
