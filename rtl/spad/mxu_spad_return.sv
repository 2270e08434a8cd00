`include "mxu_assert.svh"

module mxu_spad_return
  import mxu_pkg::*;
  import mxu_spad_pkg::*;
#(
  parameter  int unsigned BANKS      = SPAD_BANKS,
  parameter  int unsigned FIRST_SLOT = 0,
  parameter  int unsigned SLOTS      = SPAD_SLOTS,
  localparam int unsigned BANK_W     = $clog2(BANKS)
) (
  input  logic                                       clk_i,
  input  logic                                       rst_ni,
  input  logic     [          SLOTS-1:0]             slot_gnt_i,
  input  logic     [SPAD_REQUESTERS-1:0]             req_we_i,
  input  logic     [          SLOTS-1:0][BANK_W-1:0] slot_bank_i,
  input  granule_t [          BANKS-1:0]             bank_rdata_i,
  output logic     [          SLOTS-1:0]             rvalid_o,
  output granule_t [          SLOTS-1:0]             rdata_o
);

  if ((SLOTS < 1) || (FIRST_SLOT + SLOTS > SPAD_SLOTS)) begin : g_bad_slots
    $error("mxu_spad_return: SLOTS from FIRST_SLOT must lie within the %0d slots", SPAD_SLOTS);
  end

  logic [SLOTS-1:0] slot_rd;

  always_comb begin
    for (int unsigned s = 0; s < SLOTS; s++) begin
      slot_rd[s] = slot_gnt_i[s] && !req_we_i[spad_slot_owner(FIRST_SLOT+s)];
    end
  end

  for (genvar s = 0; s < SLOTS; s++) begin : g_read_return
    mxu_spad_read_return #(
      .BANKS(BANKS)
    ) u_read_return (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .rd_i        (slot_rd[s]),
      .bank_i      (slot_bank_i[s]),
      .bank_rdata_i(bank_rdata_i),
      .rvalid_o    (rvalid_o[s]),
      .rdata_o     (rdata_o[s])
    );
  end

  `MXU_ASSERT_KNOWN(spad_return_we_known, req_we_i)

endmodule
