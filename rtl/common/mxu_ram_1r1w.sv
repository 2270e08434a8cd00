`include "mxu_assert.svh"

module mxu_ram_1r1w #(
  parameter int unsigned DEPTH = 32,
  parameter int unsigned WIDTH = 4096,
  localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
  input  logic              clk_i,
  input  logic              rst_ni,
  input  logic              rd_en_i,
  input  logic [ADDR_W-1:0] rd_addr_i,
  output logic [WIDTH-1:0]  rd_data_o,
  input  logic              wr_en_i,
  input  logic [ADDR_W-1:0] wr_addr_i,
  input  logic [WIDTH-1:0]  wr_data_i
);

  logic [WIDTH-1:0] mem_q [DEPTH];
  logic [WIDTH-1:0] rd_data_q;

  always_ff @(posedge clk_i) begin
    if (wr_en_i) begin
      mem_q[wr_addr_i] <= wr_data_i;
    end
  end

  // a read of the row written in the same cycle is undefined on the macros, so the
  // model returns unknown bits rather than either the old or the new row
  always_ff @(posedge clk_i) begin
    if (rd_en_i) begin
`ifndef SYNTHESIS
      if (wr_en_i && (wr_addr_i == rd_addr_i)) begin
        rd_data_q <= 'x;
      end else begin
        rd_data_q <= mem_q[rd_addr_i];
      end
`else
      rd_data_q <= mem_q[rd_addr_i];
`endif
    end
  end

  assign rd_data_o = rd_data_q;

  `MXU_ASSERT_KNOWN(ram_1r1w_ctrl_known, {rd_en_i, wr_en_i})
  `MXU_ASSERT(ram_1r1w_raddr_range, rd_en_i |-> (32'(rd_addr_i) < DEPTH))
  `MXU_ASSERT(ram_1r1w_waddr_range, wr_en_i |-> (32'(wr_addr_i) < DEPTH))

endmodule
