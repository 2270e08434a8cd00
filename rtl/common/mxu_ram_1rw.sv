`include "mxu_assert.svh"

module mxu_ram_1rw #(
  parameter int unsigned DEPTH = 1024,
  parameter int unsigned WIDTH = 128,
  localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
  input  logic              clk_i,
  input  logic              rst_ni,
  input  logic              req_i,
  input  logic              we_i,
  input  logic [ADDR_W-1:0] addr_i,
  input  logic [WIDTH-1:0]  wdata_i,
  output logic [WIDTH-1:0]  rdata_o
);

  // contents are not reset and read as unknown until written
  logic [WIDTH-1:0] mem_q [DEPTH];
  logic [WIDTH-1:0] rdata_q;

  always_ff @(posedge clk_i) begin
    if (req_i) begin
      if (we_i) begin
        mem_q[addr_i] <= wdata_i;
      end else begin
        rdata_q <= mem_q[addr_i];
      end
    end
  end

  assign rdata_o = rdata_q;

  `MXU_ASSERT_KNOWN(ram_1rw_ctrl_known, {req_i, we_i})
  `MXU_ASSERT(ram_1rw_addr_known, req_i |-> !$isunknown(addr_i))
  `MXU_ASSERT(ram_1rw_addr_range, req_i |-> (32'(addr_i) < DEPTH))

endmodule
