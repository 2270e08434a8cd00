`include "mxu_assert.svh"

module mxu_spad_access
  import mxu_pkg::*;
  import mxu_spad_pkg::*;
#(
  parameter  int unsigned BANKS         = SPAD_BANKS,
  parameter  int unsigned ROWS_PER_BANK = SPAD_DEPTH,
  localparam int unsigned ROW_W         = $clog2(ROWS_PER_BANK)
) (
  input  logic                            clk_i,
  input  logic                            rst_ni,
  input  logic     [      SPAD_SLOTS-1:0] slot_valid_i,
  input  gaddr_t   [      SPAD_SLOTS-1:0] slot_addr_i,
  input  granule_t [SPAD_WRITE_SLOTS-1:0] slot_wdata_i,
  input  logic     [ SPAD_REQUESTERS-1:0] req_we_i,
  output logic     [      SPAD_SLOTS-1:0] slot_gnt_o,
  output logic                            conflict_o,
  output granule_t [           BANKS-1:0] bank_rdata_o
);

  logic     [BANKS-1:0]            bank_req;
  logic     [BANKS-1:0]            bank_we;
  logic     [BANKS-1:0][ROW_W-1:0] bank_row;
  granule_t [BANKS-1:0]            bank_wdata;

  // arbitration and request mux
  mxu_spad_xbar #(
    .BANKS(BANKS),
    .ROW_W(ROW_W)
  ) u_xbar (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .slot_valid_i(slot_valid_i),
    .slot_addr_i (slot_addr_i),
    .slot_wdata_i(slot_wdata_i),
    .req_we_i    (req_we_i),
    .slot_gnt_o  (slot_gnt_o),
    .bank_req_o  (bank_req),
    .bank_we_o   (bank_we),
    .bank_row_o  (bank_row),
    .bank_wdata_o(bank_wdata),
    .conflict_o  (conflict_o)
  );

  // access registers and macros
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    mxu_spad_bank #(
      .ROWS_PER_BANK(ROWS_PER_BANK)
    ) u_bank (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (bank_req[b]),
      .we_i   (bank_we[b]),
      .row_i  (bank_row[b]),
      .wdata_i(bank_wdata[b]),
      .rdata_o(bank_rdata_o[b])
    );
  end

  `MXU_ASSERT_KNOWN(spad_access_control_known, {slot_gnt_o, conflict_o})

endmodule
