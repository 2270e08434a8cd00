`include "mxu_assert.svh"

module mxu_unpack
  import mxu_pkg::*;
#(
  parameter int unsigned ROWS      = 8,
  parameter int unsigned WR_ROWS   = UNPACK_WR_ROWS,
  // more ports than rows only for an operand file with more ports
  parameter int unsigned WR_PORTS  = WR_ROWS,
  parameter int unsigned BUF_BEATS = 6
) (
  input logic clk_i,
  input logic rst_ni,

  // unpacker A and B commands
  input  cmd_t  [1:0] cmd_i,
  input  logic  [1:0] cmd_start_i,
  output logic  [1:0] cmd_ready_o,
  output logic  [1:0] done_valid_o,
  output done_t [1:0] done_o,
  input  logic  [1:0] done_ready_i,
  output logic  [1:0] busy_o,

  // scratchpad read ports
  output logic     [1:0][UNPACK_GRANULES-1:0] spad_valid_o,
  output gaddr_t   [1:0][UNPACK_GRANULES-1:0] spad_addr_o,
  input  logic     [1:0][UNPACK_GRANULES-1:0] spad_gnt_i,
  input  logic     [1:0][UNPACK_GRANULES-1:0] spad_rvalid_i,
  input  granule_t [1:0][UNPACK_GRANULES-1:0] spad_rdata_i,

  // operand file
  output srf_wr_t [1:0][WR_PORTS-1:0] srf_wr_o,
  output logic    [1:0]               srf_step_done_o,
  input  logic    [1:0]               srf_free_i,
  input  logic    [1:0]               srf_free_next_i,

  output unpack_evt_t [1:0] evt_o
);

  for (genvar u = 0; u < 2; u++) begin : g_unit
    mxu_unpacker #(
      .ROWS     (ROWS),
      .UNIT_B   (u == 1),
      .WR_ROWS  (WR_ROWS),
      .WR_PORTS (WR_PORTS),
      .BUF_BEATS(BUF_BEATS)
    ) u_unpacker (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cmd_i          (cmd_i[u]),
      .cmd_start_i    (cmd_start_i[u]),
      .cmd_ready_o    (cmd_ready_o[u]),
      .done_valid_o   (done_valid_o[u]),
      .done_o         (done_o[u]),
      .done_ready_i   (done_ready_i[u]),
      .busy_o         (busy_o[u]),
      .spad_valid_o   (spad_valid_o[u]),
      .spad_addr_o    (spad_addr_o[u]),
      .spad_gnt_i     (spad_gnt_i[u]),
      .spad_rvalid_i  (spad_rvalid_i[u]),
      .spad_rdata_i   (spad_rdata_i[u]),
      .srf_wr_o       (srf_wr_o[u]),
      .srf_step_done_o(srf_step_done_o[u]),
      .srf_free_i     (srf_free_i[u]),
      .srf_free_next_i(srf_free_next_i[u]),
      .evt_o          (evt_o[u])
    );
  end

  unpack_cmd_t  [1:0] cmd;
  unpack_spec_t [1:0] spec;

  for (genvar u = 0; u < 2; u++) begin : g_spec
    assign cmd[u]  = unpack_cmd_t'(cmd_i[u]);
    assign spec[u] = unpack_spec_t'(cmd[u].head.spec);
  end

  // unit field routing
  `MXU_ASSERT(unpack_a_unit, cmd_start_i[0] |-> !spec[0].unit_b)
  `MXU_ASSERT(unpack_b_unit, cmd_start_i[1] |-> spec[1].unit_b)
  `MXU_ASSERT(unpack_b_no_transpose, cmd_start_i[1] |-> !spec[1].transpose)

endmodule
