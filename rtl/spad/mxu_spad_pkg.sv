package mxu_spad_pkg;

  import mxu_pkg::*;

  // requester slot order
  localparam int unsigned SPAD_SLOT_UNPACK_A = 0;
  localparam int unsigned SPAD_SLOT_UNPACK_B = SPAD_SLOT_UNPACK_A + UNPACK_GRANULES;
  localparam int unsigned SPAD_SLOT_PACK = SPAD_SLOT_UNPACK_B + UNPACK_GRANULES;
  localparam int unsigned SPAD_SLOT_DMA = SPAD_SLOT_PACK + PACK_GRANULES;
  localparam int unsigned SPAD_SLOTS = SPAD_SLOT_DMA + DMA_GRANULES;

  // write slots come last
  localparam int unsigned SPAD_WRITE_SLOTS = SPAD_SLOTS - SPAD_SLOT_PACK;

  function automatic spad_requester_e spad_slot_owner(int unsigned slot);
    if (slot < SPAD_SLOT_UNPACK_B) begin
      return SPAD_REQ_UNPACK_A;
    end else if (slot < SPAD_SLOT_PACK) begin
      return SPAD_REQ_UNPACK_B;
    end else if (slot < SPAD_SLOT_DMA) begin
      return SPAD_REQ_PACK;
    end
    return SPAD_REQ_DMA;
  endfunction

endpackage
