`include "mxu_assert.svh"

module mxu_spad_read_return
  import mxu_pkg::*;
#(
  parameter  int unsigned BANKS  = SPAD_BANKS,
  localparam int unsigned BANK_W = $clog2(BANKS)
) (
  input  logic                  clk_i,
  input  logic                  rst_ni,
  input  logic                  rd_i,
  input  logic     [BANK_W-1:0] bank_i,
  input  granule_t [ BANKS-1:0] bank_rdata_i,
  output logic                  rvalid_o,
  output granule_t              rdata_o
);

  // read pipeline stages
  logic                  rd_access_q;
  logic                  rd_macro_q;
  logic                  rvalid_q;
  logic     [BANK_W-1:0] bank_access_q;
  logic     [BANK_W-1:0] bank_macro_q;
  granule_t              rdata_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_access_q <= 1'b0;
      rd_macro_q  <= 1'b0;
      rvalid_q    <= 1'b0;
    end else begin
      rd_access_q <= rd_i;
      rd_macro_q  <= rd_access_q;
      rvalid_q    <= rd_macro_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_i) begin
      bank_access_q <= bank_i;
    end
    if (rd_access_q) begin
      bank_macro_q <= bank_access_q;
    end
    if (rd_macro_q) begin
      rdata_q <= bank_rdata_i[bank_macro_q];
    end
  end

  assign rvalid_o = rvalid_q;
  assign rdata_o  = rdata_q;

  `MXU_ASSERT_KNOWN(spad_read_return_rd_known, rd_i)
  `MXU_ASSERT(spad_read_return_bank_known, rd_i |-> !$isunknown(bank_i))

endmodule
