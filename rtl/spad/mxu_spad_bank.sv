`include "mxu_assert.svh"

module mxu_spad_bank
  import mxu_pkg::*;
#(
  parameter int unsigned ROWS_PER_BANK = SPAD_DEPTH,
  localparam int unsigned ROW_W = $clog2(ROWS_PER_BANK)
) (
  input  logic                 clk_i,
  input  logic                 rst_ni,
  input  logic                 req_i,
  input  logic                 we_i,
  input  logic     [ROW_W-1:0] row_i,
  input  granule_t             wdata_i,
  output granule_t             rdata_o
);

  logic                 req_q;
  logic                 we_q;
  logic     [ROW_W-1:0] row_q;
  granule_t             wdata_q;

  // access register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q <= 1'b0;
      we_q  <= 1'b0;
    end else begin
      req_q <= req_i;
      we_q  <= req_i && we_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_i) begin
      row_q <= row_i;
    end
    if (req_i && we_i) begin
      wdata_q <= wdata_i;
    end
  end

  mxu_ram_1rw #(
    .DEPTH(ROWS_PER_BANK),
    .WIDTH(GRANULE_W)
  ) u_ram (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .req_i  (req_q),
    .we_i   (we_q),
    .addr_i (row_q),
    .wdata_i(wdata_q),
    .rdata_o(rdata_o)
  );

  `MXU_ASSERT_KNOWN(spad_bank_req_known, req_i)
  `MXU_ASSERT(spad_bank_access_known, req_i |-> !$isunknown({we_i, row_i}))

endmodule
