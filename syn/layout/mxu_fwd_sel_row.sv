`include "mxu_assert.svh"

// The flow sets only value parameters of a layout's top module, so the Dst select of one row
// is laid out inside this wrapper, which gives it the row type of mxu_math_array.
module mxu_fwd_sel_row
  import mxu_pkg::*;
  import mxu_math_pkg::*;
#(
  localparam type row_t = logic [COLS-1:0][SLOT_W-1:0],
  localparam int unsigned DISTANCES = FWD_DISTANCES,
  localparam int unsigned DIST_W    = FWD_DIST_W,
  localparam int unsigned WHERE_W   = ACC_BLOCK_W + 1
) (
  input logic clk_i,
  // verilator lint_off SYNCASYNCNET
  // the reset also disables the concurrent assertions, which counts as a synchronous use
  input logic rst_ni,
  // verilator lint_on SYNCASYNCNET

  input  logic                            rd_valid_i,
  input  logic                            rd_clear_i,
  input  logic [WHERE_W-1:0]              rd_where_i,
  input  logic [DISTANCES:1]              ahead_valid_i,
  input  logic [DISTANCES:1][WHERE_W-1:0] ahead_where_i,
  output logic                            ram_rd_o,

  input  row_t              ram_data_i,
  input  logic              wr_valid_i,
  input  row_t              wr_data_i,
  output logic [  COLS-1:0] self_o,
  output logic [DIST_W-1:0] dist_o,
  output row_t              dst_o
);

  mxu_fwd_sel #(
    .data_t(row_t),
    .GROUPS(COLS)
  ) u_fwd_sel (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .rd_valid_i   (rd_valid_i),
    .rd_clear_i   (rd_clear_i),
    .rd_where_i   (rd_where_i),
    .ahead_valid_i(ahead_valid_i),
    .ahead_where_i(ahead_where_i),
    .ram_rd_o     (ram_rd_o),
    .ram_data_i   (ram_data_i),
    .wr_valid_i   (wr_valid_i),
    .wr_data_i    (wr_data_i),
    .self_o       (self_o),
    .dist_o       (dist_o),
    .dst_o        (dst_o)
  );

  `MXU_ASSERT_KNOWN(fwd_sel_row_valids_known, {rd_valid_i, wr_valid_i})

endmodule
