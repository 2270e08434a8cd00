`include "mxu_assert.svh"

module mxu_cmd_pool
  import mxu_pkg::*;
(
  input  logic                                       clk_i,
  input  logic                                       rst_ni,
  input  logic                                       push_i,
  input  engine_e                                    push_list_i,
  input  cmd_t                                       push_cmd_i,
  input  logic    [    ENGINES-1:0]                  start_i,
  output logic    [    ENGINES-1:0]                  dec_valid_o,
  output cmd_t    [    ENGINES-1:0]                  dec_cmd_o,
  output logic    [    ENGINES-1:0][CMD_COUNT_W-1:0] queue_count_o,
  output logic    [    ENGINES-1:0][CMD_COUNT_W-1:0] queue_room_o,
  output logic    [CMD_COUNT_W-1:0]                  free_o,
  output logic                                       empty_o
);

  localparam int unsigned RESERVED = 4;
  localparam int unsigned LIST_W = $clog2(ENGINES);
  localparam int unsigned OCCUPANCY_W = 2;
  localparam int unsigned PREFETCH = 3;

  typedef logic [CMD_PTR_W-1:0] ptr_t;
  typedef logic [CMD_COUNT_W-1:0] count_t;

  // a row returns to the free list when it is read, but counts on its list until it
  // reaches the decode register
  ptr_t [CMD_DEPTH-1:0] next_d, next_q;
  ptr_t [ENGINES-1:0] head_d, head_q;
  ptr_t [ENGINES-1:0] tail_d, tail_q;
  count_t [ENGINES-1:0] linked_d, linked_q;
  count_t [ENGINES-1:0] held_d, held_q;
  ptr_t free_head_d, free_head_q;
  ptr_t free_tail_d, free_tail_q;
  count_t free_linked_d, free_linked_q;
  count_t free_d, free_q;

  // prefetch stages
  logic [ENGINES-1:0] dec_valid_d, dec_valid_q;
  logic [ENGINES-1:0] stage_valid_d, stage_valid_q;
  logic [ENGINES-1:0] spare_valid_d, spare_valid_q;
  cmd_t [ENGINES-1:0] dec_q;
  cmd_t [ENGINES-1:0] stage_q;
  cmd_t [ENGINES-1:0] spare_q;
  logic [ENGINES-1:0] inflight_d, inflight_q;
  logic [LIST_W-1:0] rr_d, rr_q;

  logic rd_en;
  ptr_t rd_addr;
  ptr_t rd_next;
  cmd_t rd_data;

  logic math_rd_en;
  ptr_t math_rd_addr;
  ptr_t math_rd_next;
  cmd_t math_rd_data;

  mxu_ram_1r1w #(
    .DEPTH(CMD_DEPTH),
    .WIDTH(CMD_W)
  ) u_ram (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .rd_en_i  (rd_en),
    .rd_addr_i(rd_addr),
    .rd_data_o(rd_data),
    .wr_en_i  (push_i),
    .wr_addr_i(free_head_q),
    .wr_data_i(push_cmd_i)
  );

  // math has its own copy, written by every push, so its refill never waits for the round robin
  mxu_ram_1r1w #(
    .DEPTH(CMD_DEPTH),
    .WIDTH(CMD_W)
  ) u_ram_math (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .rd_en_i  (math_rd_en),
    .rd_addr_i(math_rd_addr),
    .rd_data_o(math_rd_data),
    .wr_en_i  (push_i),
    .wr_addr_i(free_head_q),
    .wr_data_i(push_cmd_i)
  );

  // refills are requested from flops, to keep the engines' ready out of the arbiter and free
  // list. a spare stage catches a stalled engine's read
  logic [ENGINES-1:0] dec_free;
  logic [ENGINES-1:0] dec_load;
  logic [ENGINES-1:0] stage_load;
  logic [ENGINES-1:0] spare_load;
  logic [ENGINES-1:0] need;

  always_comb begin
    for (int unsigned l = 0; l < ENGINES; l++) begin
      logic [OCCUPANCY_W-1:0] occupancy;
      occupancy = OCCUPANCY_W'(dec_valid_q[l]) + OCCUPANCY_W'(stage_valid_q[l])
                + OCCUPANCY_W'(spare_valid_q[l]) + OCCUPANCY_W'(inflight_q[l]);
      dec_free[l] = !dec_valid_q[l] || start_i[l];
      dec_load[l] = dec_free[l] && (stage_valid_q[l] || inflight_q[l]);
      stage_load[l] = dec_free[l] ? (stage_valid_q[l] && (spare_valid_q[l] || inflight_q[l]))
                                  : (!stage_valid_q[l] && inflight_q[l]);
      spare_load[l] = !dec_free[l] && stage_valid_q[l] && !spare_valid_q[l] && inflight_q[l];
      need[l] = (linked_q[l] != '0) && (32'(occupancy) < PREFETCH);
    end
  end

  // refill reads
  logic [ENGINES-1:0] read;
  logic [ENGINES-1:0] shared_need;
  logic [ LIST_W-1:0] rd_list;

  assign math_rd_en   = need[ENG_MATH];
  assign math_rd_addr = head_q[ENG_MATH];
  assign math_rd_next = next_q[math_rd_addr];

  always_comb begin
    shared_need           = need;
    shared_need[ENG_MATH] = 1'b0;
    read                  = '0;
    rd_list               = rr_q;
    rd_en                 = 1'b0;
    for (int unsigned k = 0; k < ENGINES; k++) begin
      int unsigned idx;
      idx = 32'(rr_q) + k;
      if (idx >= ENGINES) begin
        idx = idx - ENGINES;
      end
      if (!rd_en && shared_need[idx]) begin
        rd_en   = 1'b1;
        rd_list = LIST_W'(idx);
      end
    end
    read[rd_list]  = rd_en;
    read[ENG_MATH] = math_rd_en;
    if (!rd_en) begin
      rr_d = rr_q;
    end else if (32'(rd_list) == ENGINES - 1) begin
      rr_d = '0;
    end else begin
      rr_d = rd_list + LIST_W'(1'b1);
    end
  end

  assign rd_addr = head_q[rd_list];
  assign rd_next = next_q[rd_addr];

  // a read is issued only while fewer than three commands are held or in flight, so the
  // spare stage and a read in flight never meet
  assign dec_valid_d = ~dec_free | dec_load;
  assign stage_valid_d = (dec_free & stage_valid_q & (spare_valid_q | inflight_q))
                       | (~dec_free & (stage_valid_q | inflight_q));
  assign spare_valid_d = ~dec_free & (spare_valid_q | (stage_valid_q & inflight_q));
  assign inflight_d = read;

  cmd_t [ENGINES-1:0] fill;

  always_comb begin
    for (int unsigned l = 0; l < ENGINES; l++) begin
      fill[l] = rd_data;
    end
    fill[ENG_MATH] = math_rd_data;
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned l = 0; l < ENGINES; l++) begin
      if (dec_load[l]) begin
        dec_q[l] <= stage_valid_q[l] ? stage_q[l] : fill[l];
      end
      if (stage_load[l]) begin
        stage_q[l] <= spare_valid_q[l] ? spare_q[l] : fill[l];
      end
      if (spare_load[l]) begin
        spare_q[l] <= fill[l];
      end
    end
  end

  // list and free list pointers
  logic   [ENGINES-1:0] push_here;
  ptr_t                 new_entry;
  ptr_t                 first_freed;
  count_t               returned;

  assign new_entry   = free_head_q;
  assign first_freed = math_rd_en ? math_rd_addr : rd_addr;

  always_comb begin
    next_d        = next_q;
    head_d        = head_q;
    tail_d        = tail_q;
    linked_d      = linked_q;
    held_d        = held_q;
    free_head_d   = free_head_q;
    free_tail_d   = free_tail_q;
    free_linked_d = free_linked_q + count_t'(rd_en) + count_t'(math_rd_en) - count_t'(push_i);
    returned      = free_q;

    // rows read this cycle return with math's row first, because its address is known early
    if (push_i) begin
      free_head_d = next_q[free_head_q];
    end
    if (math_rd_en || rd_en) begin
      free_tail_d = rd_en ? rd_addr : math_rd_addr;
      if ((free_linked_q == '0) || ((free_linked_q == count_t'(1)) && push_i)) begin
        free_head_d = first_freed;
      end
    end

    // write the free tail link even if a push takes the row, to keep the push out of the
    // select. that link is never read
    if ((math_rd_en || rd_en) && (free_linked_q != '0)) begin
      next_d[free_tail_q] = first_freed;
    end

    // the link out of math's row only matters when the shared read frees a row behind it
    if (math_rd_en) begin
      next_d[math_rd_addr] = rd_addr;
    end

    // list links go last, so the late push selects at the end of the link multiplexers. the
    // rows linked above are never a written list tail
    for (int unsigned l = 0; l < ENGINES; l++) begin
      push_here[l] = push_i && (32'(push_list_i) == l);
      returned     = returned + count_t'(dec_load[l]);

      if (read[l]) begin
        head_d[l] = (l == 32'(ENG_MATH)) ? math_rd_next : rd_next;
      end
      if (push_here[l]) begin
        tail_d[l] = new_entry;
        if ((linked_q[l] == '0) || ((linked_q[l] == count_t'(1)) && read[l])) begin
          head_d[l] = new_entry;
        end else begin
          next_d[tail_q[l]] = new_entry;
        end
      end
      linked_d[l] = linked_q[l] + count_t'(push_here[l]) - count_t'(read[l]);
      held_d[l]   = held_q[l] + count_t'(push_here[l]) - count_t'(dec_load[l]);
    end

    // the late push only selects the decrement
    free_d = push_i ? returned - count_t'(1) : returned;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < CMD_DEPTH; i++) begin
        next_q[i] <= ptr_t'(i + 1);
      end
      head_q        <= '0;
      tail_q        <= '0;
      linked_q      <= '0;
      held_q        <= '0;
      free_head_q   <= '0;
      free_tail_q   <= ptr_t'(CMD_DEPTH - 1);
      free_linked_q <= count_t'(CMD_DEPTH);
      free_q        <= count_t'(CMD_DEPTH);
      dec_valid_q   <= '0;
      stage_valid_q <= '0;
      spare_valid_q <= '0;
      inflight_q    <= '0;
      rr_q          <= '0;
    end else begin
      next_q        <= next_d;
      head_q        <= head_d;
      tail_q        <= tail_d;
      linked_q      <= linked_d;
      held_q        <= held_d;
      free_head_q   <= free_head_d;
      free_tail_q   <= free_tail_d;
      free_linked_q <= free_linked_d;
      free_q        <= free_d;
      dec_valid_q   <= dec_valid_d;
      stage_valid_q <= stage_valid_d;
      spare_valid_q <= spare_valid_d;
      inflight_q    <= inflight_d;
      rr_q          <= rr_d;
    end
  end

  // a list takes a shared entry only while the other lists' unused reserve stays free
  count_t [ENGINES-1:0] reserve;
  count_t               reserve_total;

  always_comb begin
    reserve_total = '0;
    for (int unsigned l = 0; l < ENGINES; l++) begin
      if (held_q[l] < count_t'(RESERVED)) begin
        reserve[l] = count_t'(RESERVED) - held_q[l];
      end else begin
        reserve[l] = '0;
      end
      reserve_total = reserve_total + reserve[l];
    end
    for (int unsigned l = 0; l < ENGINES; l++) begin
      count_t others;
      others = reserve_total - reserve[l];
      if (free_q > others) begin
        queue_room_o[l] = free_q - others;
      end else begin
        queue_room_o[l] = '0;
      end
      queue_count_o[l] = held_q[l] + count_t'(dec_valid_q[l]);
    end
  end

  assign dec_valid_o = dec_valid_q;
  assign dec_cmd_o   = dec_q;
  assign free_o      = free_q;
  assign empty_o     = (held_q == '0) && (dec_valid_q == '0);

`ifndef SYNTHESIS
  // disable iff reads rst_ni as a synchronous signal in the lint model only
  // verilator lint_off SYNCASYNCNET

  // pool invariants
  count_t               held_sum;
  count_t               linked_sum;
  logic                 held_split_ok;
  logic   [ENGINES-1:0] shared_inflight;
  ptr_t                 push_tail;
  logic                 push_links;
  logic                 free_links;
  logic                 push_link_apart;

  assign push_tail = tail_q[push_list_i];
  assign push_links = push_i && (linked_q[push_list_i] > count_t'(read[push_list_i]));
  assign free_links = (math_rd_en || rd_en) && (free_linked_q != '0);
  assign push_link_apart = (!math_rd_en || (push_tail != math_rd_addr))
                        && (!free_links || (push_tail != free_tail_q));

  always_comb begin
    shared_inflight           = inflight_q;
    shared_inflight[ENG_MATH] = 1'b0;
    held_sum                  = free_q;
    linked_sum                = free_linked_q;
    held_split_ok             = 1'b1;
    for (int unsigned l = 0; l < ENGINES; l++) begin
      held_sum   = held_sum + held_q[l];
      linked_sum = linked_sum + linked_q[l];
      if (held_q[l] != linked_q[l] + count_t'(stage_valid_q[l]) + count_t'(spare_valid_q[l])
          + count_t'(inflight_q[l])) begin
        held_split_ok = 1'b0;
      end
    end
  end

  `MXU_ASSERT(pool_count_total, 32'(held_sum) == CMD_DEPTH)
  `MXU_ASSERT(pool_row_total, 32'(linked_sum) == CMD_DEPTH)
  `MXU_ASSERT(pool_held_split, held_split_ok)
  `MXU_ASSERT(pool_push_has_room, push_i |-> (queue_room_o[push_list_i] != '0))
  `MXU_ASSERT(pool_push_has_row, push_i |-> (free_linked_q != '0))
  `MXU_ASSERT(pool_read_nonempty, rd_en |-> (linked_q[rd_list] != '0))
  `MXU_ASSERT(pool_read_not_written, (rd_en && push_i) |-> (rd_addr != free_head_q))
  `MXU_ASSERT(pool_math_read_not_written, (math_rd_en && push_i) |-> (math_rd_addr != free_head_q))
  `MXU_ASSERT(pool_shared_not_math, rd_en |-> (rd_list != LIST_W'(ENG_MATH)))
  `MXU_ASSERT(pool_math_read_nonempty, math_rd_en |-> (linked_q[ENG_MATH] != '0))
  `MXU_ASSERT(pool_frees_distinct, (rd_en && math_rd_en) |-> (rd_addr != math_rd_addr))
  `MXU_ASSERT(pool_push_link_apart, push_links |-> push_link_apart)
  `MXU_ASSERT(pool_spare_no_overrun, (inflight_q & spare_valid_q) == '0)
  `MXU_ASSERT(pool_stage_behind_decode, (stage_valid_q & ~dec_valid_q) == '0)
  `MXU_ASSERT(pool_spare_behind_stage, (spare_valid_q & ~stage_valid_q) == '0)
  `MXU_ASSERT(pool_inflight_shared_onehot, $onehot0(shared_inflight))
  `MXU_ASSERT(pool_start_needs_valid, (start_i & ~dec_valid_q) == '0)
  `MXU_ASSERT_KNOWN(pool_ctrl_known, {push_i, start_i})

  // shadow owner of every row, and a walk of every list, to catch a row on two lists
  localparam logic [LIST_W-1:0] OWNER_FREE = '1;

  logic [CMD_DEPTH-1:0][LIST_W-1:0] owner_q;
  logic                             walk_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < CMD_DEPTH; i++) begin
        owner_q[i] <= OWNER_FREE;
      end
    end else begin
      if (rd_en) begin
        owner_q[rd_addr] <= OWNER_FREE;
      end
      if (math_rd_en) begin
        owner_q[math_rd_addr] <= OWNER_FREE;
      end
      if (push_i) begin
        owner_q[new_entry] <= LIST_W'(push_list_i);
      end
    end
  end

  always_comb begin
    walk_ok = 1'b1;
    for (int unsigned l = 0; l <= ENGINES; l++) begin
      ptr_t                     entry;
      ptr_t                     last;
      count_t                   length;
      logic        [LIST_W-1:0] owner;
      int unsigned              owned;
      if (l == ENGINES) begin
        entry  = free_head_q;
        last   = free_tail_q;
        length = free_linked_q;
        owner  = OWNER_FREE;
      end else begin
        entry  = head_q[l];
        last   = tail_q[l];
        length = linked_q[l];
        owner  = LIST_W'(l);
      end
      owned = 0;
      for (int unsigned i = 0; i < CMD_DEPTH; i++) begin
        if (owner_q[i] == owner) begin
          owned++;
        end
      end
      if (owned != 32'(length)) begin
        walk_ok = 1'b0;
      end
      for (int unsigned k = 0; k < CMD_DEPTH; k++) begin
        if (k < 32'(length)) begin
          if (owner_q[entry] != owner) begin
            walk_ok = 1'b0;
          end
          if ((k + 1 == 32'(length)) && (entry != last)) begin
            walk_ok = 1'b0;
          end
          entry = next_q[entry];
        end
      end
    end
  end

  `MXU_ASSERT(pool_lists_disjoint, walk_ok)
  `MXU_ASSERT(pool_push_row_free, push_i |-> (owner_q[new_entry] == OWNER_FREE))
  `MXU_ASSERT(pool_read_row_owned, rd_en |-> (owner_q[rd_addr] == rd_list))
  `MXU_ASSERT(pool_math_row_owned, math_rd_en |-> (owner_q[math_rd_addr] == LIST_W'(ENG_MATH)))

  `MXU_COVER(pool_list_takes_all, queue_count_o[ENG_DMA] == count_t'(CMD_DEPTH - 4 * RESERVED + 1))
  `MXU_COVER(pool_back_to_back, start_i[ENG_MATH] ##1 start_i[ENG_MATH])
  `MXU_COVER(pool_spare_taken, spare_load != '0)
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
