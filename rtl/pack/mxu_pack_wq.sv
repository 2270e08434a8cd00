`include "mxu_assert.svh"

module mxu_pack_wq
  import mxu_pkg::*;
#(
  parameter  int unsigned GRANULES = PACK_GRANULES,
  localparam int unsigned PAIRS    = GRANULES * (GRANULES - 1) / 2
) (
  input logic clk_i,
  // verilator lint_off SYNCASYNCNET
  // the reset also disables the concurrent assertions, which counts as a synchronous use
  input logic rst_ni,
  // verilator lint_on SYNCASYNCNET

  // beat from the conversion pipeline
  input  logic                    push_i,
  input  logic                    push_we_i,
  input  logic                    push_last_i,
  input  logic     [GRANULES-1:0] push_mask_i,
  input  gaddr_t   [GRANULES-1:0] push_addr_i,
  input  granule_t [GRANULES-1:0] push_data_i,
  output logic                    full_o,
  output logic                    last_done_o,

  // scratchpad port
  output logic     [GRANULES-1:0] spad_valid_o,
  output logic                    spad_we_o,
  output gaddr_t   [GRANULES-1:0] spad_addr_o,
  output granule_t [GRANULES-1:0] spad_wdata_o,
  input  logic     [GRANULES-1:0] spad_gnt_i
);

  localparam int unsigned BANK_W = SPAD_BANK_W;

  logic     [   PAIRS-1:0] push_clash;
  logic                    head_valid_q;
  logic                    tail_valid_q;
  logic                    head_we_q;
  logic                    tail_we_q;
  logic                    head_last_q;
  logic                    tail_last_q;
  gaddr_t   [GRANULES-1:0] head_addr_q;
  gaddr_t   [GRANULES-1:0] tail_addr_q;
  granule_t [GRANULES-1:0] head_data_q;
  granule_t [GRANULES-1:0] tail_data_q;
  logic     [GRANULES-1:0] head_pend_q;
  logic     [GRANULES-1:0] tail_pend_q;
  logic     [   PAIRS-1:0] head_clash_q;
  logic     [   PAIRS-1:0] tail_clash_q;
  logic                    pop;
  logic                    head_from_input;
  logic                    head_from_tail;
  logic                    tail_from_input;
  logic     [GRANULES-1:0] present;
  logic     [GRANULES-1:0] granted;

  // granule pairs of a beat that share a bank, found before the beat enters the queue
  always_comb begin
    int unsigned pair;
    pair = 0;
    for (int unsigned p = 0; p < GRANULES; p++) begin
      for (int unsigned q = 0; q < p; q++) begin
        push_clash[pair] = (push_addr_i[q][BANK_W-1:0] == push_addr_i[p][BANK_W-1:0]);
        pair++;
      end
    end
  end

  // requests come from the head's flops, and a lower pending granule of the same bank
  // holds a granule back
  always_comb begin
    int unsigned pair;
    pair = 0;
    for (int unsigned p = 0; p < GRANULES; p++) begin
      present[p] = head_pend_q[p];
      for (int unsigned q = 0; q < p; q++) begin
        if (head_pend_q[q] && head_clash_q[pair]) begin
          present[p] = 1'b0;
        end
        pair++;
      end
    end
  end

  assign spad_valid_o    = present;
  assign spad_we_o       = head_we_q;
  assign spad_addr_o     = head_addr_q;
  assign spad_wdata_o    = head_data_q;
  assign granted         = present & spad_gnt_i;
  assign pop             = head_valid_q && ((head_pend_q & ~granted) == '0);
  assign full_o          = tail_valid_q;
  assign last_done_o     = pop && head_we_q && head_last_q;

  // a push goes to the head when it is free or leaves in this cycle, and a push only
  // happens while the tail is free
  assign head_from_input = push_i && (!head_valid_q || pop);
  assign head_from_tail  = pop && tail_valid_q;
  assign tail_from_input = push_i && head_valid_q && !pop;

  always_ff @(posedge clk_i) begin
    if (head_from_input) begin
      head_last_q  <= push_last_i;
      head_addr_q  <= push_addr_i;
      head_data_q  <= push_data_i;
      head_clash_q <= push_clash;
    end else if (head_from_tail) begin
      head_last_q  <= tail_last_q;
      head_addr_q  <= tail_addr_q;
      head_data_q  <= tail_data_q;
      head_clash_q <= tail_clash_q;
    end
    if (tail_from_input) begin
      tail_last_q  <= push_last_i;
      tail_addr_q  <= push_addr_i;
      tail_data_q  <= push_data_i;
      tail_clash_q <= push_clash;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= 1'b0;
      tail_valid_q <= 1'b0;
      head_we_q    <= 1'b0;
      tail_we_q    <= 1'b0;
      head_pend_q  <= '0;
      tail_pend_q  <= '0;
    end else begin
      head_valid_q <= head_from_input || head_from_tail || (head_valid_q && !pop);
      tail_valid_q <= tail_from_input || (tail_valid_q && !pop);
      if (head_from_input) begin
        head_we_q   <= push_we_i;
        head_pend_q <= push_mask_i;
      end else if (head_from_tail) begin
        head_we_q   <= tail_we_q;
        head_pend_q <= tail_pend_q;
      end else begin
        head_pend_q <= head_pend_q & ~granted;
      end
      if (tail_from_input) begin
        tail_we_q   <= push_we_i;
        tail_pend_q <= push_mask_i;
      end
    end
  end

  // checks
  logic bank_clash;

  always_comb begin
    bank_clash = 1'b0;
    for (int unsigned p = 0; p < GRANULES; p++) begin
      for (int unsigned q = 0; q < p; q++) begin
        if (present[p] && present[q] && spad_addr_o[p][BANK_W-1:0] == spad_addr_o[q][BANK_W-1:0]) begin
          bank_clash = 1'b1;
        end
      end
    end
  end

  `MXU_ASSERT(pack_bank_unique, !bank_clash)
  `MXU_ASSERT(pack_write_queue_order, tail_valid_q |-> head_valid_q)
  `MXU_ASSERT(pack_write_queue_idle, !head_valid_q |-> (head_pend_q == '0))
  `MXU_ASSERT(pack_write_queue_push, push_i |-> !tail_valid_q)
  `MXU_ASSERT(pack_spad_gnt_requested, (spad_gnt_i & ~spad_valid_o) == '0)
  `MXU_ASSERT_KNOWN(pack_write_queue_known, {head_valid_q, tail_valid_q, spad_we_o})

  // ungranted granules are presented again
  logic [GRANULES-1:0] held_back;

  assign held_back = present & ~granted;

  `MXU_ASSERT(pack_ungranted_held, held_back != '0 |=> ((present & $past(held_back)) == $past
                                   (held_back)) && $stable({head_we_q, head_addr_q, head_data_q}))

endmodule
