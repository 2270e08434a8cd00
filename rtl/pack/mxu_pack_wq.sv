`include "mxu_assert.svh"

module mxu_pack_wq
  import mxu_pkg::*;
  import mxu_pack_pkg::*;
#(
  localparam int unsigned GRANULES = PACK_GRANULES,
  localparam int unsigned LANES    = PACK_LANES,
  localparam int unsigned PAIRS    = GRANULES * (GRANULES - 1) / 2
) (
  input logic clk_i,
  input logic rst_ni,

  // first stage and lanes
  input  logic                          stage_valid_i,
  input  pack_write_t                   stage_i,
  input  logic        [LANES-1:0][31:0] result_i,
  input  logic        [LANES-1:0]       lane_sat_i,
  output pack_en_t                      pipe_en_o,
  output logic                          last_done_o,
  output logic                          sat_o,

  // scratchpad port
  output logic     [GRANULES-1:0] spad_valid_o,
  output logic                    spad_we_o,
  output gaddr_t   [GRANULES-1:0] spad_addr_o,
  output granule_t [GRANULES-1:0] spad_wdata_o,
  input  logic     [GRANULES-1:0] spad_gnt_i
);

  localparam int unsigned BANK_W = SPAD_BANK_W;
  localparam int unsigned BEAT_ROWS = PACK_BEAT_ROWS;
  localparam int unsigned ROW_GRANULES = GRANULES / BEAT_ROWS;

  // conversion pipeline
  logic                       pipe_en;
  logic                       p1_valid_q;
  logic                       p2_valid_q;
  pack_write_t                p1_q;
  pack_write_t                p2_q;
  granule_t    [GRANULES-1:0] p2_data;
  logic                       p2_sat;
  logic                       sat_q;

  // write queue
  logic                       push;
  logic                       push_we;
  logic                       push_last;
  logic        [GRANULES-1:0] push_mask;
  gaddr_t      [GRANULES-1:0] push_addr;
  granule_t    [GRANULES-1:0] push_data;
  logic        [   PAIRS-1:0] push_clash;
  logic                       head_valid_q;
  logic                       tail_valid_q;
  logic                       tail_valid_d;
  pack_en_t                   hold_q;
  logic                       pipe_hold_q;
  logic                       head_we_q;
  logic                       tail_we_q;
  logic                       head_last_q;
  logic                       tail_last_q;
  gaddr_t      [GRANULES-1:0] head_addr_q;
  gaddr_t      [GRANULES-1:0] tail_addr_q;
  granule_t    [GRANULES-1:0] head_data_q;
  granule_t    [GRANULES-1:0] tail_data_q;
  logic        [GRANULES-1:0] head_pend_q;
  logic        [GRANULES-1:0] tail_pend_q;
  logic        [   PAIRS-1:0] head_clash_q;
  logic        [   PAIRS-1:0] tail_clash_q;
  logic                       pop;
  logic                       head_from_input;
  logic                       head_from_tail;
  logic                       tail_from_input;
  logic        [GRANULES-1:0] present;
  logic        [GRANULES-1:0] granted;

  // the pipeline holds whenever the queue may fill, so the enable comes from flops and the
  // scratchpad grant stays off the lane paths. Each group of pipeline registers takes its
  // own copy of the tail flag, because one flop cannot drive the whole pipeline in a cycle.
  assign pipe_en   = !pipe_hold_q;
  assign pipe_en_o = ~hold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_valid_q <= 1'b0;
      p2_valid_q <= 1'b0;
    end else if (pipe_en) begin
      p1_valid_q <= stage_valid_i;
      p2_valid_q <= p1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pipe_en) begin
      p1_q <= stage_i;
      p2_q <= p1_q;
    end
  end

  // granule packing
  always_comb begin
    p2_data = '0;
    for (int unsigned br = 0; br < BEAT_ROWS; br++) begin
      for (int unsigned j = 0; j < COLS; j++) begin
        case (p2_q.out_fmt)
          OUT_FP32, OUT_INT32: begin
            p2_data[br*ROW_GRANULES+j/4][32*(j%4)+:32] = result_i[br*COLS+j];
          end
          OUT_BF16, OUT_FP16: begin
            p2_data[br*ROW_GRANULES+j/8][16*(j%8)+:16] = result_i[br*COLS+j][15:0];
          end
          OUT_FP8_E4M3, OUT_FP8_E5M2, OUT_INT8: begin
            p2_data[br*ROW_GRANULES][8*j+:8] = result_i[br*COLS+j][7:0];
          end
          default: begin
            p2_data[br*ROW_GRANULES][8*j+:8] = result_i[br*COLS+j][7:0];
          end
        endcase
      end
    end
  end

  assign p2_sat    = |lane_sat_i;

  assign push      = pipe_en && p2_valid_q;
  assign push_we   = p2_q.beat.we;
  assign push_last = p2_q.beat.last;
  assign push_mask = p2_q.mask;
  assign push_addr = p2_q.beat.addr;
  assign push_data = p2_data;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sat_q <= 1'b0;
    end else begin
      sat_q <= push && p2_sat;
    end
  end

  assign sat_o = sat_q;
  // bank pairs per beat
  always_comb begin
    int unsigned pair;
    pair = 0;
    for (int unsigned p = 0; p < GRANULES; p++) begin
      for (int unsigned q = 0; q < p; q++) begin
        push_clash[pair] = (push_addr[q][BANK_W-1:0] == push_addr[p][BANK_W-1:0]);
        pair++;
      end
    end
  end

  // a granule waits behind a lower pending granule of its bank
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
  assign last_done_o     = pop && head_we_q && head_last_q;

  // head and tail loads
  assign head_from_input = push && (!head_valid_q || pop);
  assign head_from_tail  = pop && tail_valid_q;
  assign tail_from_input = push && head_valid_q && !pop;

  always_ff @(posedge clk_i) begin
    if (head_from_input) begin
      head_last_q  <= push_last;
      head_addr_q  <= push_addr;
      head_data_q  <= push_data;
      head_clash_q <= push_clash;
    end else if (head_from_tail) begin
      head_last_q  <= tail_last_q;
      head_addr_q  <= tail_addr_q;
      head_data_q  <= tail_data_q;
      head_clash_q <= tail_clash_q;
    end
    if (tail_from_input) begin
      tail_last_q  <= push_last;
      tail_addr_q  <= push_addr;
      tail_data_q  <= push_data;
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
      tail_valid_q <= tail_valid_d;
      if (head_from_input) begin
        head_we_q   <= push_we;
        head_pend_q <= push_mask;
      end else if (head_from_tail) begin
        head_we_q   <= tail_we_q;
        head_pend_q <= tail_pend_q;
      end else begin
        head_pend_q <= head_pend_q & ~granted;
      end
      if (tail_from_input) begin
        tail_we_q   <= push_we;
        tail_pend_q <= push_mask;
      end
    end
  end

  assign tail_valid_d = tail_from_input || (tail_valid_q && !pop);

  // keep the copies from merging
  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pipe_hold_q <= 1'b0;
      hold_q      <= '0;
    end else begin
      pipe_hold_q <= tail_valid_d;
      hold_q      <= {$bits(pack_en_t) {tail_valid_d}};
    end
  end

  // queue checks
  `MXU_ASSERT(pack_enable_copies_agree,
              (pipe_hold_q == tail_valid_q) && (hold_q == pack_en_t'({$bits(pack_en_t)
              {tail_valid_q}})))
  `MXU_ASSERT(pack_write_queue_order, tail_valid_q |-> head_valid_q)
  `MXU_ASSERT(pack_write_queue_idle, !head_valid_q |-> (head_pend_q == '0))
  `MXU_ASSERT(pack_spad_gnt_requested, (spad_gnt_i & ~spad_valid_o) == '0)
  `MXU_ASSERT_KNOWN(pack_write_queue_known, {head_valid_q, tail_valid_q, pipe_hold_q, hold_q,
                                             spad_we_o})

`ifndef SYNTHESIS
  // one granule per bank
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

  // ungranted granules are presented again
  logic [GRANULES-1:0] held_back;

  assign held_back = present & ~granted;

  `MXU_ASSERT(pack_ungranted_held, held_back != '0 |=> ((present & $past(held_back)) == $past
                                   (held_back)) && $stable({head_we_q, head_addr_q, head_data_q}))

  // beats accepted at the stage port, oldest first, and the granules of the oldest already
  // granted
  localparam int unsigned BEATS_KEPT = 4;
  localparam int unsigned KEPT_PTR_W = $clog2(BEATS_KEPT);

  pack_write_t [BEATS_KEPT-1:0] kept_q;
  logic        [KEPT_PTR_W-1:0] kept_wr_q;
  logic        [KEPT_PTR_W-1:0] kept_rd_q;
  logic        [  KEPT_PTR_W:0] kept_count_q;
  logic        [  GRANULES-1:0] written_q;
  logic                         accepted;
  // verilator lint_off UNUSEDSIGNAL
  // the output format stays before the queue
  pack_write_t                  oldest;
  // verilator lint_on UNUSEDSIGNAL
  logic        [  GRANULES-1:0] owed;
  logic        [  GRANULES-1:0] written;
  logic                         oldest_done;
  logic                         oldest_matches;
  logic                         queue_kept;

  assign accepted    = stage_valid_i && pipe_en;
  assign oldest      = kept_q[kept_rd_q];
  assign owed        = oldest.mask & ~written_q;
  assign written     = spad_valid_o & spad_gnt_i;
  assign oldest_done = (kept_count_q != '0) && ((owed & ~written) == '0);

  always_comb begin
    logic moved;
    moved = 1'b0;
    for (int unsigned g = 0; g < GRANULES; g++) begin
      moved |= written[g] && (spad_addr_o[g] != oldest.beat.addr[g]);
    end
    oldest_matches = (kept_count_q != '0) && ((written & ~owed) == '0)
                  && (spad_we_o == oldest.beat.we) && !moved;
    queue_kept = (32'(kept_count_q) <= BEATS_KEPT) && ((written == '0) || oldest_matches)
              && (last_done_o == (oldest_done && oldest.beat.we && oldest.beat.last));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kept_wr_q    <= '0;
      kept_rd_q    <= '0;
      kept_count_q <= '0;
      written_q    <= '0;
    end else begin
      kept_wr_q    <= kept_wr_q + KEPT_PTR_W'(accepted);
      kept_rd_q    <= kept_rd_q + KEPT_PTR_W'(oldest_done);
      kept_count_q <= kept_count_q + (KEPT_PTR_W + 1)'(accepted) - (KEPT_PTR_W + 1)'(oldest_done);
      written_q    <= oldest_done ? '0 : (written_q | written);
    end
  end

  always_ff @(posedge clk_i) begin
    if (accepted) begin
      kept_q[kept_wr_q] <= stage_i;
    end
  end

  `MXU_ASSERT(pack_write_queue_kept, queue_kept)
`endif

endmodule
