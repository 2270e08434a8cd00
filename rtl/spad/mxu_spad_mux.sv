`include "mxu_assert.svh"

module mxu_spad_mux
  import mxu_pkg::*;
  import mxu_spad_pkg::*;
#(
  parameter  int unsigned BANKS  = SPAD_BANKS,
  parameter  int unsigned ROW_W  = $clog2(SPAD_DEPTH),
  localparam int unsigned BANK_W = $clog2(BANKS)
) (
  input  logic                            clk_i,
  input  logic                            rst_ni,
  input  logic     [      SPAD_SLOTS-1:0] sel_i,
  input  gaddr_t   [      SPAD_SLOTS-1:0] slot_addr_i,
  input  granule_t [SPAD_WRITE_SLOTS-1:0] slot_wdata_i,
  output logic     [           ROW_W-1:0] row_o,
  output granule_t                        wdata_o
);

  // granted slot select
  always_comb begin
    row_o   = '0;
    wdata_o = '0;
    for (int unsigned s = 0; s < SPAD_SLOTS; s++) begin
      if (sel_i[s]) begin
        row_o |= slot_addr_i[s][BANK_W+:ROW_W];
      end
    end
    for (int unsigned w = 0; w < SPAD_WRITE_SLOTS; w++) begin
      if (sel_i[SPAD_SLOT_PACK+w]) begin
        wdata_o |= slot_wdata_i[w];
      end
    end
  end

`ifndef SYNTHESIS
  // the grant checks of mxu_spad never see a row or write data, so the bank access is
  // compared here with the address and data of the slot it serves
  for (genvar s = 0; s < SPAD_SLOTS; s++) begin : g_row_chk
    `MXU_ASSERT(spad_mux_row, sel_i[s] |-> (row_o == slot_addr_i[s][BANK_W+:ROW_W]))
  end

  for (genvar w = 0; w < SPAD_WRITE_SLOTS; w++) begin : g_wdata_chk
    `MXU_ASSERT(spad_mux_wdata, sel_i[SPAD_SLOT_PACK+w] |-> (wdata_o == slot_wdata_i[w]))
  end
`endif

endmodule
