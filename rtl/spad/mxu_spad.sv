`include "mxu_assert.svh"

module mxu_spad
  import mxu_pkg::*;
  import mxu_spad_pkg::*;
#(
  parameter int unsigned BANKS = SPAD_BANKS,
  parameter int unsigned ROWS_PER_BANK = SPAD_DEPTH
) (
  input logic clk_i,
  input logic rst_ni,

  // unpackers, read only
  input  logic     [1:0][UNPACK_GRANULES-1:0] unpack_valid_i,
  input  gaddr_t   [1:0][UNPACK_GRANULES-1:0] unpack_addr_i,
  output logic     [1:0][UNPACK_GRANULES-1:0] unpack_gnt_o,
  output logic     [1:0][UNPACK_GRANULES-1:0] unpack_rvalid_o,
  output granule_t [1:0][UNPACK_GRANULES-1:0] unpack_rdata_o,

  // pack port
  input  logic     [PACK_GRANULES-1:0] pack_valid_i,
  input  logic                         pack_we_i,
  input  gaddr_t   [PACK_GRANULES-1:0] pack_addr_i,
  input  granule_t [PACK_GRANULES-1:0] pack_wdata_i,
  output logic     [PACK_GRANULES-1:0] pack_gnt_o,
  output logic     [PACK_GRANULES-1:0] pack_rvalid_o,
  output granule_t [PACK_GRANULES-1:0] pack_rdata_o,

  // dma port
  input  logic     [DMA_GRANULES-1:0] dma_valid_i,
  input  logic                        dma_we_i,
  input  gaddr_t   [DMA_GRANULES-1:0] dma_addr_i,
  input  granule_t [DMA_GRANULES-1:0] dma_wdata_i,
  output logic     [DMA_GRANULES-1:0] dma_gnt_o,
  output logic     [DMA_GRANULES-1:0] dma_rvalid_o,
  output granule_t [DMA_GRANULES-1:0] dma_rdata_o,

  output logic conflict_o
);

  localparam int unsigned BANK_W = $clog2(BANKS);
  localparam int unsigned ROW_W = $clog2(ROWS_PER_BANK);

  if ((BANKS < 2) || (BANKS > SPAD_BANKS) || ((1 << BANK_W) != BANKS)) begin : g_bad_banks
    $error("mxu_spad: BANKS must be a power of two from 2 to %0d", SPAD_BANKS);
  end

  if ((ROWS_PER_BANK < 2) || (ROWS_PER_BANK > (1 << (GADDR_W - BANK_W)))
      || ((1 << ROW_W) != ROWS_PER_BANK)) begin : g_bad_depth
    $error("mxu_spad: ROWS_PER_BANK must be a power of two from 2 to %0d", 1 << (GADDR_W - BANK_W));
  end

  // three-stage read pipeline
  if (SPAD_RD_LATENCY != 3) begin : g_bad_latency
    $error("mxu_spad: the read pipeline has three stages");
  end

  // flattened slots
  logic     [      SPAD_SLOTS-1:0]             slot_valid;
  gaddr_t   [      SPAD_SLOTS-1:0]             slot_addr;
  logic     [      SPAD_SLOTS-1:0][BANK_W-1:0] slot_bank;
  granule_t [SPAD_WRITE_SLOTS-1:0]             slot_wdata;
  logic     [ SPAD_REQUESTERS-1:0]             req_we;
  logic     [      SPAD_SLOTS-1:0]             slot_gnt;
  logic     [      SPAD_SLOTS-1:0]             rvalid;
  granule_t [      SPAD_SLOTS-1:0]             rdata;

  always_comb begin
    for (int unsigned g = 0; g < UNPACK_GRANULES; g++) begin
      slot_valid[SPAD_SLOT_UNPACK_A+g] = unpack_valid_i[0][g];
      slot_addr[SPAD_SLOT_UNPACK_A+g]  = unpack_addr_i[0][g];
      slot_valid[SPAD_SLOT_UNPACK_B+g] = unpack_valid_i[1][g];
      slot_addr[SPAD_SLOT_UNPACK_B+g]  = unpack_addr_i[1][g];
    end
    for (int unsigned g = 0; g < PACK_GRANULES; g++) begin
      slot_valid[SPAD_SLOT_PACK+g] = pack_valid_i[g];
      slot_addr[SPAD_SLOT_PACK+g]  = pack_addr_i[g];
      slot_wdata[g]                = pack_wdata_i[g];
    end
    for (int unsigned g = 0; g < DMA_GRANULES; g++) begin
      slot_valid[SPAD_SLOT_DMA+g] = dma_valid_i[g];
      slot_addr[SPAD_SLOT_DMA+g]  = dma_addr_i[g];
      slot_wdata[PACK_GRANULES+g] = dma_wdata_i[g];
    end
    for (int unsigned s = 0; s < SPAD_SLOTS; s++) begin
      slot_bank[s] = slot_addr[s][BANK_W-1:0];
    end
  end

  always_comb begin
    req_we                = '0;
    req_we[SPAD_REQ_PACK] = pack_we_i;
    req_we[SPAD_REQ_DMA]  = dma_we_i;
  end

  // arbitration, access registers and macros
  granule_t [BANKS-1:0] bank_rdata;

  mxu_spad_access #(
    .BANKS        (BANKS),
    .ROWS_PER_BANK(ROWS_PER_BANK)
  ) u_access (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .slot_valid_i(slot_valid),
    .slot_addr_i (slot_addr),
    .slot_wdata_i(slot_wdata),
    .req_we_i    (req_we),
    .slot_gnt_o  (slot_gnt),
    .conflict_o  (conflict_o),
    .bank_rdata_o(bank_rdata)
  );

  // read return
  mxu_spad_return #(
    .BANKS     (BANKS),
    .FIRST_SLOT(SPAD_SLOT_UNPACK_A),
    .SLOTS     (SPAD_SLOT_PACK)
  ) u_unpack_return (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .slot_gnt_i  (slot_gnt[SPAD_SLOT_PACK-1:0]),
    .req_we_i    (req_we),
    .slot_bank_i (slot_bank[SPAD_SLOT_PACK-1:0]),
    .bank_rdata_i(bank_rdata),
    .rvalid_o    (rvalid[SPAD_SLOT_PACK-1:0]),
    .rdata_o     (rdata[SPAD_SLOT_PACK-1:0])
  );

  mxu_spad_return #(
    .BANKS     (BANKS),
    .FIRST_SLOT(SPAD_SLOT_PACK),
    .SLOTS     (SPAD_WRITE_SLOTS)
  ) u_write_return (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .slot_gnt_i  (slot_gnt[SPAD_SLOTS-1:SPAD_SLOT_PACK]),
    .req_we_i    (req_we),
    .slot_bank_i (slot_bank[SPAD_SLOTS-1:SPAD_SLOT_PACK]),
    .bank_rdata_i(bank_rdata),
    .rvalid_o    (rvalid[SPAD_SLOTS-1:SPAD_SLOT_PACK]),
    .rdata_o     (rdata[SPAD_SLOTS-1:SPAD_SLOT_PACK])
  );

  // back to the requester ports
  always_comb begin
    for (int unsigned g = 0; g < UNPACK_GRANULES; g++) begin
      unpack_gnt_o[0][g]    = slot_gnt[SPAD_SLOT_UNPACK_A+g];
      unpack_rvalid_o[0][g] = rvalid[SPAD_SLOT_UNPACK_A+g];
      unpack_rdata_o[0][g]  = rdata[SPAD_SLOT_UNPACK_A+g];
      unpack_gnt_o[1][g]    = slot_gnt[SPAD_SLOT_UNPACK_B+g];
      unpack_rvalid_o[1][g] = rvalid[SPAD_SLOT_UNPACK_B+g];
      unpack_rdata_o[1][g]  = rdata[SPAD_SLOT_UNPACK_B+g];
    end
    for (int unsigned g = 0; g < PACK_GRANULES; g++) begin
      pack_gnt_o[g]    = slot_gnt[SPAD_SLOT_PACK+g];
      pack_rvalid_o[g] = rvalid[SPAD_SLOT_PACK+g];
      pack_rdata_o[g]  = rdata[SPAD_SLOT_PACK+g];
    end
    for (int unsigned g = 0; g < DMA_GRANULES; g++) begin
      dma_gnt_o[g]    = slot_gnt[SPAD_SLOT_DMA+g];
      dma_rvalid_o[g] = rvalid[SPAD_SLOT_DMA+g];
      dma_rdata_o[g]  = rdata[SPAD_SLOT_DMA+g];
    end
  end

  `MXU_ASSERT_KNOWN(spad_we_known, {pack_we_i, dma_we_i})

`ifndef SYNTHESIS
  // requester ports in one vector each, unpackers first
  localparam int unsigned PORT_GRANULES = 2 * UNPACK_GRANULES + PACK_GRANULES + DMA_GRANULES;
  localparam int unsigned LATENCY_W = $clog2(SPAD_RD_LATENCY + 1);
  localparam int unsigned WAIT_W = $clog2(SPAD_REQUESTERS);

  logic [        PORT_GRANULES-1:0]                    port_valid;
  logic [        PORT_GRANULES-1:0]                    port_write;
  logic [PORT_GRANULES*GADDR_W-1:0]                    port_addr;
  logic [        PORT_GRANULES-1:0]                    port_gnt;
  logic [        PORT_GRANULES-1:0]                    port_rvalid;
  logic [        PORT_GRANULES-1:0]                    port_read;
  logic [                BANKS-1:0][PORT_GRANULES-1:0] port_in_bank;

  assign port_valid = {dma_valid_i, pack_valid_i, unpack_valid_i};
  assign port_write = {
    {DMA_GRANULES{dma_we_i}}, {PACK_GRANULES{pack_we_i}}, {(2 * UNPACK_GRANULES) {1'b0}}
  };
  assign port_addr = {dma_addr_i, pack_addr_i, unpack_addr_i};
  assign port_gnt = {dma_gnt_o, pack_gnt_o, unpack_gnt_o};
  assign port_rvalid = {dma_rvalid_o, pack_rvalid_o, unpack_rvalid_o};
  assign port_read = port_gnt & ~port_write;

  always_comb begin
    for (int unsigned b = 0; b < BANKS; b++) begin
      for (int unsigned k = 0; k < PORT_GRANULES; k++) begin
        port_in_bank[b][k] = (port_addr[k*GADDR_W+:BANK_W] == BANK_W'(b));
      end
    end
  end

  // cycles since reset, so that $past never looks into the reset
  logic [LATENCY_W-1:0] since_reset_q;
  logic                 past_known;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_reset_q <= '0;
    end else if (since_reset_q != LATENCY_W'(SPAD_RD_LATENCY)) begin
      since_reset_q <= since_reset_q + LATENCY_W'(1'b1);
    end
  end

  assign past_known = (since_reset_q == LATENCY_W'(SPAD_RD_LATENCY));

  // consecutive cycles each granule has waited
  logic [PORT_GRANULES-1:0][WAIT_W-1:0] waited_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waited_q <= '0;
    end else begin
      for (int unsigned k = 0; k < PORT_GRANULES; k++) begin
        waited_q[k] <= (port_valid[k] && !port_gnt[k]) ? waited_q[k] + WAIT_W'(1'b1) : '0;
      end
    end
  end

  `MXU_ASSERT(spad_grant_needs_request, (port_gnt & ~port_valid) == '0)
  `MXU_ASSERT(spad_conflict_when_refused, conflict_o == |(port_valid & ~port_gnt))
  `MXU_ASSERT(spad_read_returned, past_known |-> (port_rvalid == $past(port_read, SPAD_RD_LATENCY)))

  for (genvar b = 0; b < BANKS; b++) begin : g_bank_chk
    `MXU_ASSERT(spad_bank_granted_once, $onehot0(port_gnt & port_in_bank[b]))
    `MXU_ASSERT(spad_asked_bank_granted,
                |(port_valid & port_in_bank[b]) |-> |(port_gnt & port_in_bank[b]))
  end

  // round robin over the requesters, so a held granule waits at most one cycle per other requester
  for (genvar k = 0; k < PORT_GRANULES; k++) begin : g_granule_chk
    `MXU_ASSERT(spad_granted_within_bound,
                (port_valid[k] && (waited_q[k] == WAIT_W'(SPAD_REQUESTERS - 1))) |-> port_gnt[k])
  end

  // ungranted granules presented again
  for (genvar u = 0; u < 2; u++) begin : g_unpack_held
    for (genvar g = 0; g < UNPACK_GRANULES; g++) begin : g_granule
      `MXU_ASSUME(spad_unpack_granule_held,
                  (unpack_valid_i[u][g] && !unpack_gnt_o[u][g]) |=> unpack_valid_i[u][g] && $stable(
                      unpack_addr_i[u][g]
                  ))
    end
  end

  for (genvar g = 0; g < PACK_GRANULES; g++) begin : g_pack_held
    `MXU_ASSUME(spad_pack_granule_held,
                (pack_valid_i[g] && !pack_gnt_o[g]) |=> pack_valid_i[g] && $stable(
                    {pack_we_i, pack_addr_i[g]}
                ))
    `MXU_ASSUME(spad_pack_wdata_held,
                (pack_valid_i[g] && pack_we_i && !pack_gnt_o[g]) |=> $stable(pack_wdata_i[g]))
  end

  for (genvar g = 0; g < DMA_GRANULES; g++) begin : g_dma_held
    `MXU_ASSUME(
        spad_dma_granule_held,
        (dma_valid_i[g] && !dma_gnt_o[g]) |=> dma_valid_i[g] && $stable({dma_we_i, dma_addr_i[g]}))
    `MXU_ASSUME(spad_dma_wdata_held,
                (dma_valid_i[g] && dma_we_i && !dma_gnt_o[g]) |=> $stable(dma_wdata_i[g]))
  end
`endif

endmodule
