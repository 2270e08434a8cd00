`include "mxu_assert.svh"

module mxu_spad_xbar
  import mxu_pkg::*;
  import mxu_spad_pkg::*;
#(
  parameter  int unsigned BANKS  = SPAD_BANKS,
  parameter  int unsigned ROW_W  = $clog2(SPAD_DEPTH),
  localparam int unsigned BANK_W = $clog2(BANKS)
) (
  input  logic                                       clk_i,
  input  logic                                       rst_ni,
  input  logic     [      SPAD_SLOTS-1:0]            slot_valid_i,
  input  gaddr_t   [      SPAD_SLOTS-1:0]            slot_addr_i,
  input  granule_t [SPAD_WRITE_SLOTS-1:0]            slot_wdata_i,
  input  logic     [ SPAD_REQUESTERS-1:0]            req_we_i,
  output logic     [      SPAD_SLOTS-1:0]            slot_gnt_o,
  output logic     [           BANKS-1:0]            bank_req_o,
  output logic     [           BANKS-1:0]            bank_we_o,
  output logic     [           BANKS-1:0][ROW_W-1:0] bank_row_o,
  output granule_t [           BANKS-1:0]            bank_wdata_o,
  output logic                                       conflict_o
);

  logic [SPAD_SLOTS-1:0][          BANKS-1:0] slot_hit;
  logic [     BANKS-1:0][SPAD_REQUESTERS-1:0] bank_req;
  logic [     BANKS-1:0][SPAD_REQUESTERS-1:0] bank_gnt;
  logic [     BANKS-1:0][     SPAD_SLOTS-1:0] bank_sel;

  // bank decode
  always_comb begin
    for (int unsigned s = 0; s < SPAD_SLOTS; s++) begin
      for (int unsigned b = 0; b < BANKS; b++) begin
        slot_hit[s][b] = slot_valid_i[s] && (slot_addr_i[s][BANK_W-1:0] == BANK_W'(b));
      end
    end
  end

  always_comb begin
    bank_req = '0;
    for (int unsigned b = 0; b < BANKS; b++) begin
      for (int unsigned s = 0; s < SPAD_SLOTS; s++) begin
        bank_req[b][spad_slot_owner(s)] |= slot_hit[s][b];
      end
    end
  end

  // per-bank round robin
  for (genvar b = 0; b < BANKS; b++) begin : g_arb
    mxu_spad_arb u_arb (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .req_i (bank_req[b]),
      .gnt_o (bank_gnt[b])
    );
  end

  // granted slot of each bank
  always_comb begin
    for (int unsigned b = 0; b < BANKS; b++) begin
      for (int unsigned s = 0; s < SPAD_SLOTS; s++) begin
        bank_sel[b][s] = slot_hit[s][b] && bank_gnt[b][spad_slot_owner(s)];
      end
    end
  end

  always_comb begin
    slot_gnt_o = '0;
    for (int unsigned s = 0; s < SPAD_SLOTS; s++) begin
      for (int unsigned b = 0; b < BANKS; b++) begin
        slot_gnt_o[s] |= bank_sel[b][s];
      end
    end
  end

  // bank access
  always_comb begin
    for (int unsigned b = 0; b < BANKS; b++) begin
      bank_req_o[b] = |bank_req[b];
      bank_we_o[b]  = |(bank_gnt[b] & req_we_i);
    end
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_mux
    mxu_spad_mux #(
      .BANKS(BANKS),
      .ROW_W(ROW_W)
    ) u_mux (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .sel_i       (bank_sel[b]),
      .slot_addr_i (slot_addr_i),
      .slot_wdata_i(slot_wdata_i),
      .row_o       (bank_row_o[b]),
      .wdata_o     (bank_wdata_o[b])
    );
  end

  assign conflict_o = |(bank_req & ~bank_gnt);

`ifndef SYNTHESIS
  // requester rules
  logic [BANKS-1:0][SPAD_REQUESTERS-1:0] multi_hit;
  logic [BANKS-1:0][SPAD_REQUESTERS-1:0] seen_hit;

  always_comb begin
    multi_hit = '0;
    seen_hit  = '0;
    for (int unsigned b = 0; b < BANKS; b++) begin
      for (int unsigned s = 0; s < SPAD_SLOTS; s++) begin
        if (slot_hit[s][b]) begin
          multi_hit[b][spad_slot_owner(s)] |= seen_hit[b][spad_slot_owner(s)];
          seen_hit[b][spad_slot_owner(s)] = 1'b1;
        end
      end
    end
  end

  `MXU_ASSERT(spad_one_slot_per_bank, multi_hit == '0)
  `MXU_ASSERT_KNOWN(spad_valid_known, slot_valid_i)

  for (genvar s = 0; s < SPAD_SLOTS; s++) begin : g_slot_chk
    `MXU_ASSERT(spad_slot_addr_known, slot_valid_i[s] |-> !$isunknown(slot_addr_i[s]))
  end
`endif

endmodule
