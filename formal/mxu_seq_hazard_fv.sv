module mxu_seq_hazard_fv
  import mxu_pkg::*;
  import mxu_math_pkg::*;
#(
  parameter int unsigned ROWS = 1,
  parameter int unsigned INFLIGHT_W = 4,
  parameter int unsigned TAG_W = 4
) (
  input logic                   clk_i,
  input logic                   rst_ni,
  input cmd_t                   cmd_i,
  input logic                   cmd_start_i,
  input logic                   srf_rd_ready_i,
  input logic                   done_ready_i,
  input logic                   watch_half_i,
  input logic [ACC_BLOCK_W-1:0] watch_block_i
);

  localparam int unsigned STAGE_RD = ACC_RD_OFFSET;
  localparam int unsigned STAGE_REQ = STAGE_RD - 1;
  localparam int unsigned STAGE_A = STAGE_RD + ACC_RD_LATENCY;
  localparam int unsigned STAGE_W = MATH_LATENCY;
  localparam int unsigned DISTANCES = STAGE_W - STAGE_RD;
  localparam int unsigned HISTORY = STAGE_A + DISTANCES;
  localparam int unsigned DIST_W = $clog2(DISTANCES + 1);
  localparam int unsigned COUNT_W = $clog2(HISTORY + 1);

  // data abstracted to write tags: the number of earlier writes to the watched block
  typedef struct packed {
    logic             watched;
    logic [TAG_W-1:0] number;
  } tag_t;

  logic              cmd_ready;
  logic              done_valid;
  done_t             done;
  logic              busy;
  logic              srf_rd_en;
  logic        [1:0] srf_rd_a_tile;
  logic        [2:0] srf_rd_b_block;
  logic        [3:0] srf_rd_a_row;
  logic              srf_release;
  math_issue_t       issue;
  acc_wr_t           acc_wr;
  math_perf_t        perf;

  mxu_seq #(
    .ROWS      (ROWS),
    .INFLIGHT_W(INFLIGHT_W)
  ) u_dut (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .cmd_i           (cmd_i),
    .cmd_start_i     (cmd_start_i),
    .cmd_ready_o     (cmd_ready),
    .done_valid_o    (done_valid),
    .done_o          (done),
    .done_ready_i    (done_ready_i),
    .busy_o          (busy),
    .srf_rd_en_o     (srf_rd_en),
    .srf_rd_a_tile_o (srf_rd_a_tile),
    .srf_rd_b_block_o(srf_rd_b_block),
    .srf_rd_a_row_o  (srf_rd_a_row),
    .srf_rd_ready_i  (srf_rd_ready_i),
    .srf_release_o   (srf_release),
    .issue_o         (issue),
    .acc_wr_i        (acc_wr),
    .perf_o          (perf)
  );

  // reset in the first cycle only
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !init_q);
  end

  // command protocol, and the count rules of push validation
  math_cmd_t  cmd;
  math_spec_t spec;
  logic       elementwise;

  assign cmd         = math_cmd_t'(cmd_i);
  assign spec        = math_spec_t'(cmd.head.spec);
  assign elementwise = (spec.op != MOP_MATMUL);

  always_comb begin
    if (cmd_start_i) begin
      assume (cmd_ready);
      assume (cmd.passes inside {[1 : MATH_PASSES_MAX]});
      assume (cmd.m_count inside {[1 : MATH_M_MAX]});
      assume (cmd.n_count inside {[1 : MATH_N_MAX]});
      assume (cmd.k_steps != '0);
      if (cmd.stochastic) begin
        assume (spec.acc_fmt inside {ACC_BF16, ACC_FP16});
      end
      if ((spec.op inside {MOP_ELWADD, MOP_ELWSUB}) || (spec.opnd_fmt == OPND_INT8)) begin
        assume (cmd.passes == 3'd1);
      end
      if (elementwise) begin
        assume (cmd.n_count == 3'd1);
        assume (32'(cmd.a_base) < A_TILES * KDIM / ROWS);
      end else begin
        assume (32'(cmd.a_base) < A_TILES);
      end
    end
  end

  // one watched block, any block, fixed for the whole trace
  logic                   watch_half_q;
  logic [ACC_BLOCK_W-1:0] watch_block_q;

  always_ff @(posedge clk_i) begin
    watch_half_q  <= watch_half_i;
    watch_block_q <= watch_block_i;
  end

  always_comb begin
    if (!init_q) begin
      assume ((watch_half_i == watch_half_q) && (watch_block_i == watch_block_q));
    end
  end

  // a hazard stall in the cycle before
  logic stalled_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      stalled_q <= 1'b0;
    end else begin
      stalled_q <= perf.stall_hazard;
    end
  end

  // math control pipeline, stage s holding the instruction issued s cycles ago, and the
  // writes of the last two cycles
  typedef struct packed {
    logic                   valid;
    logic                   half;
    logic [ACC_BLOCK_W-1:0] block;
    acc_fmt_e               acc_fmt;
    logic                   clear;
    logic                   last;
    tag_t                   tag;
  } stage_t;

  stage_t [HISTORY:1] stage_q;
  stage_t             issued;
  logic   [TAG_W-1:0] writes_q;
  logic               issue_watched;

  assign issue_watched = (issue.half == watch_half_i) && (issue.block == watch_block_i);

  always_comb begin
    issued             = '0;
    issued.valid       = issue.valid;
    issued.half        = issue.half;
    issued.block       = issue.block;
    issued.acc_fmt     = issue.acc_fmt;
    issued.clear       = issue.clear;
    issued.last        = issue.last;
    issued.tag.watched = issue_watched;
    issued.tag.number  = issue_watched ? writes_q : '0;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      stage_q  <= '0;
      writes_q <= '0;
    end else begin
      stage_q <= {stage_q[HISTORY-1:1], issued};
      if (issue.valid && issue_watched) begin
        writes_q <= writes_q + 1'b1;
      end
    end
  end

  // write request a cycle ahead of the write
  always_comb begin
    acc_wr       = '0;
    acc_wr.valid = stage_q[STAGE_W-1].valid;
    acc_wr.half  = stage_q[STAGE_W-1].half;
    acc_wr.block = stage_q[STAGE_W-1].block;
    acc_wr.last  = stage_q[STAGE_W-1].last;
  end

  function automatic tag_t watched_tag(logic [TAG_W-1:0] number);
    tag_t tag;
    tag.watched = 1'b1;
    tag.number  = number;
    return tag;
  endfunction

  function automatic logic same_block(stage_t a, stage_t b);
    return (a.half == b.half) && (a.block == b.block);
  endfunction

  // forwarding selection, as shipped, decided with the RAM request a cycle ahead of the read
  logic [DISTANCES:1]                ahead_valid;
  logic [DISTANCES:1][ACC_BLOCK_W:0] ahead_where;
  logic                              ram_rd;
  logic                              fwd_self;
  logic [ DIST_W-1:0]                distance;
  tag_t                              ram_tag;
  tag_t                              dst_tag;

  for (genvar d = 1; d <= DISTANCES; d++) begin : g_ahead
    assign ahead_valid[d] = stage_q[STAGE_REQ+d].valid;
    assign ahead_where[d] = {stage_q[STAGE_REQ+d].half, stage_q[STAGE_REQ+d].block};
  end

  mxu_fwd_sel #(
    .data_t(tag_t),
    .DELAY (STAGE_A - STAGE_REQ)
  ) u_fwd_sel (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .rd_valid_i   (stage_q[STAGE_REQ].valid),
    .rd_clear_i   (stage_q[STAGE_REQ].clear),
    .rd_where_i   ({stage_q[STAGE_REQ].half, stage_q[STAGE_REQ].block}),
    .ahead_valid_i(ahead_valid),
    .ahead_where_i(ahead_where),
    .ram_rd_o     (ram_rd),
    .ram_data_i   (ram_tag),
    .wr_valid_i   (stage_q[STAGE_W].valid),
    .wr_data_i    (stage_q[STAGE_W].tag),
    .self_o       (fwd_self),
    .dist_o       (distance),
    .dst_o        (dst_tag)
  );

  // accumulator RAM of the watched block, requested a cycle ahead and read in two cycles
  // like mxu_acc
  tag_t                      mem_q;
  logic                      req_q;
  tag_t [ACC_RD_LATENCY-1:0] rd_q;
  logic                      rd_watched;

  assign rd_watched = (stage_q[STAGE_REQ].half == watch_half_i)
                   && (stage_q[STAGE_REQ].block == watch_block_i);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      mem_q <= watched_tag('1);
      req_q <= 1'b0;
      rd_q  <= '0;
    end else begin
      if (stage_q[STAGE_W].valid && stage_q[STAGE_W].tag.watched) begin
        mem_q <= stage_q[STAGE_W].tag;
      end
      req_q   <= ram_rd && rd_watched;
      rd_q[0] <= req_q ? mem_q : '0;
      for (int unsigned s = 1; s < ACC_RD_LATENCY; s++) begin
        rd_q[s] <= rd_q[s-1];
      end
    end
  end

  assign ram_tag = rd_q[ACC_RD_LATENCY-1];

  // the dst at stage A, distance 1 being the combiner's own result of the cycle before
  stage_t reader;
  tag_t   dst;

  assign reader = stage_q[STAGE_A];
  assign dst    = fwd_self ? stage_q[STAGE_A+1].tag : dst_tag;

  // expected source, from the pipeline contents
  logic [DISTANCES:0] nearest;

  always_comb begin
    logic found;
    found   = 1'b0;
    nearest = '0;
    for (int unsigned d = 1; d <= DISTANCES; d++) begin
      if (!found && stage_q[STAGE_A+d].valid && same_block(stage_q[STAGE_A+d], reader)) begin
        nearest[d] = 1'b1;
        found      = 1'b1;
      end
    end
    nearest[0] = !found;
  end

  // newest write in flight to the instruction waiting at the head of the loops
  logic     head_watched;
  logic     head_inflight;
  acc_fmt_e head_newest_fmt;

  always_comb begin
    logic found;
    found           = 1'b0;
    head_newest_fmt = ACC_FP32;
    for (int unsigned s = 1; s <= STAGE_W; s++) begin
      if (!found && stage_q[s].valid && (stage_q[s].half == u_dut.instr.half)
          && (stage_q[s].block == u_dut.instr.block)) begin
        head_newest_fmt = stage_q[s].acc_fmt;
        found           = 1'b1;
      end
    end
    head_inflight = found;
  end

  assign head_watched = (u_dut.instr.half == watch_half_i) && (u_dut.instr.block == watch_block_i);

  // completions whose last write has landed and that are not yet accepted, as wide as the
  // sequencer's count of up to 16 started commands
  logic [4:0] landed_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      landed_q <= '0;
    end else begin
      landed_q <= landed_q + 5'(stage_q[STAGE_W].valid && stage_q[STAGE_W].last)
                - 5'(done_valid && done_ready_i);
    end
  end

  always_comb begin
    if (rst_ni) begin
      // a dst is exactly the newest earlier write to its block
      if (reader.valid && !reader.clear && reader.tag.watched) begin
        assert (dst == watched_tag(reader.tag.number - 1'b1));
      end

      // the source is the nearest write in flight, in the reader's accumulator format
      if (reader.valid && !reader.clear) begin
        assert (nearest == (DISTANCES + 1)'(1) << distance);
        for (int unsigned d = 1; d <= DISTANCES; d++) begin
          if (reader.tag.watched && (distance == DIST_W'(d))) begin
            assert (stage_q[STAGE_A+d].acc_fmt == reader.acc_fmt);
          end
        end
      end else begin
        assert (distance == '0);
      end
      assert (fwd_self == (distance == DIST_W'(1'b1)));

      // no read of the row written in the same cycle
      if (ram_rd && stage_q[STAGE_W-1].valid) begin
        assert (!same_block(stage_q[STAGE_REQ], stage_q[STAGE_W-1]));
      end

      // a hazard stall only holds a dst read behind a write of another format
      if (perf.stall_hazard && head_watched) begin
        assert (!u_dut.instr.clear && head_inflight && (head_newest_fmt != u_dut.instr.acc_fmt));
      end

      // a completion is presented only after the command's last write has landed
      if (done_valid) begin
        assert (landed_q != '0);
      end

      // operand reads follow the bank handshake
      assert (srf_rd_en == issue.valid);
      if (srf_rd_en) begin
        assert (srf_rd_ready_i);
      end
      if (srf_release) begin
        assert (srf_rd_en);
      end
    end
  end

  // the proof is not vacuous
  logic watched_read;

  assign watched_read = rst_ni && reader.valid && !reader.clear && reader.tag.watched;

  always_comb begin
    if (rst_ni) begin
      for (int unsigned d = 0; d <= DISTANCES; d++) begin
        cover (watched_read && (distance == DIST_W'(d)) && (reader.tag.number >= TAG_W'(2)));
      end
      cover (issue.valid && !issue.clear && issue_watched && stalled_q);
      cover (issue.valid && issue.clear && u_dut.u_hazard.query_fmt_change_o);
      cover (watched_read && fwd_self && stage_q[STAGE_A+1].clear);
      cover (done_valid && done_ready_i && busy);
      cover (perf.stall_hazard && u_dut.u_loop.spare_valid_q);
      cover (issue.reseed.load && stage_q[1].valid && stage_q[1].last && u_dut.u_loop.next_valid_q);
      cover (issue.reseed.load && stalled_q && issue.stochastic);
    end
  end

  // invariants that make the proof inductive
  function automatic logic [COUNT_W-1:0] count_in_flight(logic half, logic [ACC_BLOCK_W-1:0] block);
    logic [COUNT_W-1:0] count;
    count = '0;
    for (int unsigned s = 1; s <= STAGE_W; s++) begin
      if (stage_q[s].valid && (stage_q[s].half == half) && (stage_q[s].block == block)) begin
        count = count + 1'b1;
      end
    end
    return count;
  endfunction

  function automatic acc_fmt_e newest_fmt(logic half, logic [ACC_BLOCK_W-1:0] block,
                                          acc_fmt_e otherwise);
    acc_fmt_e fmt;
    logic     found;
    fmt   = otherwise;
    found = 1'b0;
    for (int unsigned s = 1; s <= STAGE_W; s++) begin
      if (!found && stage_q[s].valid && (stage_q[s].half == half) && (stage_q[s].block == block))
      begin
        fmt   = stage_q[s].acc_fmt;
        found = 1'b1;
      end
    end
    return fmt;
  endfunction

  // forwarding source expected for the instruction in stage s, from the stages ahead of it
  function automatic logic [DISTANCES:0] expected_pick(int unsigned reader_stage);
    logic [DISTANCES:0] pick;
    logic               found;
    pick  = '0;
    found = 1'b0;
    if (stage_q[reader_stage].valid && !stage_q[reader_stage].clear) begin
      for (int unsigned d = 1; d <= DISTANCES; d++) begin
        if (!found && stage_q[reader_stage+d].valid && same_block(
                stage_q[reader_stage+d], stage_q[reader_stage]
            )) begin
          pick[d] = 1'b1;
          found   = 1'b1;
        end
      end
      pick[0] = !found;
    end
    return pick;
  endfunction

  always_comb begin
    logic [TAG_W-1:0] number;
    logic             found;
    tag_t [HISTORY:1] landed;
    if (rst_ni) begin
      // the hazard record of the watched block; the other blocks follow by symmetry
      assert (COUNT_W'(u_dut.u_hazard.count_q[watch_half_i][watch_block_i]) == count_in_flight(
          watch_half_i, watch_block_i
      ));
      assert (u_dut.u_hazard.fmt_q[watch_half_i][watch_block_i] == newest_fmt(
          watch_half_i, watch_block_i, u_dut.u_hazard.fmt_q[watch_half_i][watch_block_i]
      ));

      // tags of the watched block count down from the newest write
      number = writes_q;
      for (int unsigned s = 1; s <= HISTORY; s++) begin
        if (stage_q[s].valid) begin
          assert (stage_q[s].tag.watched == ((stage_q[s].half == watch_half_i)
                                             && (stage_q[s].block == watch_block_i)));
          if (stage_q[s].tag.watched) begin
            number = number - 1'b1;
            assert (stage_q[s].tag.number == number);
          end
        end
        landed[s] = watched_tag(number - 1'b1);
      end
      assert (mem_q == landed[STAGE_W]);

      // every dst read already behind its nearest earlier write in the same format
      for (int unsigned s = 1; s < HISTORY; s++) begin
        if (stage_q[s].valid && !stage_q[s].clear && stage_q[s].tag.watched) begin
          found = 1'b0;
          for (int unsigned d = 1; d <= DISTANCES; d++) begin
            if (s + d <= HISTORY) begin
              if (!found && stage_q[s+d].valid && same_block(stage_q[s+d], stage_q[s])) begin
                assert (stage_q[s+d].acc_fmt == stage_q[s].acc_fmt);
                found = 1'b1;
              end
            end
          end
        end
      end

      // selection and RAM read between the request stage and stage A
      assert (u_fwd_sel.pick_q[0] == expected_pick(STAGE_RD));
      assert (req_q == (u_fwd_sel.pick_q[0][0] && stage_q[STAGE_RD].tag.watched));
      for (int unsigned s = STAGE_RD + 1; s <= STAGE_A; s++) begin
        assert (u_fwd_sel.pick_q[s-STAGE_REQ-1] == expected_pick(s));
        if (u_fwd_sel.pick_q[s-STAGE_REQ-1][0] && stage_q[s].tag.watched) begin
          assert (rd_q[s-STAGE_RD-1] == landed[STAGE_W+s-STAGE_RD]);
        end else begin
          assert (rd_q[s-STAGE_RD-1] == '0);
        end
      end
      if (stage_q[STAGE_W+1].valid) begin
        assert (u_fwd_sel.written_q == stage_q[STAGE_W+1].tag);
      end

      // select copies and the held result of distance 3 or 4
      assert (u_fwd_sel.hold_q[0].fresh == u_fwd_sel.pick_q[STAGE_A-STAGE_REQ-2][3]);
      assert (u_fwd_sel.hold_q[0].any == (u_fwd_sel.pick_q[STAGE_A-STAGE_REQ-2][3]
                                          || u_fwd_sel.pick_q[STAGE_A-STAGE_REQ-2][4]));
      assert (u_fwd_sel.sel_q[0].ram == u_fwd_sel.pick[0]);
      assert (u_fwd_sel.sel_q[0].result == u_fwd_sel.pick[2]);
      assert (u_fwd_sel.sel_q[0].held == (u_fwd_sel.pick[3] || u_fwd_sel.pick[4]));
      assert (fwd_self == u_fwd_sel.pick[1]);
      if (u_fwd_sel.sel_q[0].held) begin
        assert (u_fwd_sel.held_q[0] == (u_fwd_sel.pick[3] ? stage_q[STAGE_W+1].tag
                                                          : stage_q[STAGE_W+2].tag));
      end

      assert (u_dut.landed_q == landed_q);
      assert (u_dut.land_q == stage_q[STAGE_W].valid);
      assert (u_dut.land_last_q == (stage_q[STAGE_W].valid && stage_q[STAGE_W].last));
      if (stage_q[STAGE_W].valid) begin
        assert ((u_dut.land_half_q == stage_q[STAGE_W].half)
                && (u_dut.land_block_q == stage_q[STAGE_W].block));
      end
    end
  end

  // the sequencer's own check state against the loops and the pipeline
  localparam int unsigned PASS_W = $clog2(MATH_PASSES_MAX);
  localparam int unsigned M_W = $clog2(MATH_M_MAX);
  localparam int unsigned N_W = $clog2(MATH_N_MAX);
  localparam int unsigned SIZE_W = $bits(cmd.passes) + $bits(cmd.m_count) + $bits(cmd.n_count);
  localparam int unsigned STEPS_W = $bits(cmd.k_steps);

  function automatic logic [COUNT_W-1:0] lasts_in_flight();
    logic [COUNT_W-1:0] count;
    count = '0;
    for (int unsigned s = 1; s <= STAGE_W; s++) begin
      if (stage_q[s].valid && stage_q[s].last) begin
        count = count + 1'b1;
      end
    end
    return count;
  endfunction

  // a command record against the loop settings of the same command
  function automatic logic same_shape(logic record_release, logic [SIZE_W-1:0] record_size,
                                      logic [STEPS_W-1:0] record_steps, logic release_step,
                                      logic [PASS_W-1:0] pass_last, logic [M_W-1:0] m_last,
                                      logic [N_W-1:0] n_last, logic [STEPS_W-1:0] step_last);
    return (record_release == release_step)
        && (record_size == (pass_last + 1'b1) * (m_last + 1'b1) * (n_last + 1'b1))
        && (record_steps == step_last + 1'b1) && (record_steps != '0);
  endfunction

  // the rounding flags of a command record against those held in the loops
  function automatic logic same_flags(logic record_stochastic, logic record_reseed,
                                      sr_state_t record_seed, logic stochastic, sr_seed_t reseed);
    return (record_stochastic == stochastic) && (record_reseed == reseed.load)
        && (!reseed.load || (record_seed == reseed.seed));
  endfunction

  function automatic logic stochastic_legal(logic stochastic, acc_fmt_e acc_fmt);
    return !stochastic || (acc_fmt inside {ACC_BF16, ACC_FP16});
  endfunction

  always_comb begin
    logic [1:0] held;
    logic [1:0] next_at;
    logic       last_ahead;
    if (rst_ni) begin
      // one record per command held by the loops, in order
      held = 2'(u_dut.u_loop.valid_q) + 2'(u_dut.u_loop.next_valid_q)
           + 2'(u_dut.u_loop.spare_valid_q);
      assert (u_dut.queued_q == held);
      assert (u_dut.shape_tail_q == u_dut.shape_head_q + held);
      if (u_dut.u_loop.valid_q) begin
        assert (same_shape(
            u_dut.shape_q[u_dut.shape_head_q].release_step,
            u_dut.shape_q[u_dut.shape_head_q].step_size,
            u_dut.shape_q[u_dut.shape_head_q].k_steps,
            u_dut.u_loop.cfg_q.release_step,
            u_dut.u_loop.cfg_q.pass_last,
            u_dut.u_loop.cfg_q.m_last,
            u_dut.u_loop.cfg_q.n_last,
            u_dut.u_loop.cfg_q.step_last
        ));
        assert (u_dut.step_issued_q == (u_dut.u_loop.pass_q * (u_dut.u_loop.cfg_q.m_last + 1'b1)
                                        + u_dut.u_loop.m_q) * (u_dut.u_loop.cfg_q.n_last + 1'b1)
                                        + u_dut.u_loop.n_q);
        assert (u_dut.steps_done_q == u_dut.u_loop.cfg_q.step_last - u_dut.u_loop.steps_left_q);
      end else begin
        assert ((u_dut.step_issued_q == '0) && (u_dut.steps_done_q == '0));
      end
      next_at = u_dut.shape_head_q + 2'(u_dut.u_loop.valid_q);
      if (u_dut.u_loop.next_valid_q) begin
        assert (same_shape(
            u_dut.shape_q[next_at].release_step,
            u_dut.shape_q[next_at].step_size,
            u_dut.shape_q[next_at].k_steps,
            u_dut.u_loop.next_q.release_step,
            u_dut.u_loop.next_q.pass_last,
            u_dut.u_loop.next_q.m_last,
            u_dut.u_loop.next_q.n_last,
            u_dut.u_loop.next_q.step_last
        ));
      end
      if (u_dut.u_loop.spare_valid_q) begin
        assert (same_shape(
            u_dut.shape_q[next_at+1'b1].release_step,
            u_dut.shape_q[next_at+1'b1].step_size,
            u_dut.shape_q[next_at+1'b1].k_steps,
            u_dut.u_loop.spare_q.release_step,
            u_dut.u_loop.spare_q.pass_last,
            u_dut.u_loop.spare_q.m_last,
            u_dut.u_loop.spare_q.n_last,
            u_dut.u_loop.spare_q.step_last
        ));
      end

      // rounding flags of the commands held by the loops
      if (u_dut.u_loop.valid_q) begin
        assert (u_dut.u_loop.steps_left_q <= u_dut.u_loop.cfg_q.step_last);
        assert (stochastic_legal(u_dut.u_loop.cfg_q.stochastic, u_dut.u_loop.cfg_q.acc_fmt));
        assert (u_dut.shape_q[u_dut.shape_head_q].stochastic == u_dut.u_loop.cfg_q.stochastic);
        assert (u_dut.u_loop.reseed_q.load == (u_dut.shape_q[u_dut.shape_head_q].reseed
                                               && (u_dut.step_issued_q == '0)
                                               && (u_dut.steps_done_q == '0)));
        if (u_dut.u_loop.reseed_q.load) begin
          assert (u_dut.u_loop.reseed_q.seed == u_dut.shape_q[u_dut.shape_head_q].seed);
        end
      end else begin
        assert (!u_dut.u_loop.reseed_q.load);
      end
      if (u_dut.u_loop.next_valid_q) begin
        assert (stochastic_legal(u_dut.u_loop.next_q.stochastic, u_dut.u_loop.next_q.acc_fmt));
        assert (same_flags(
            u_dut.shape_q[next_at].stochastic,
            u_dut.shape_q[next_at].reseed,
            u_dut.shape_q[next_at].seed,
            u_dut.u_loop.next_q.stochastic,
            u_dut.u_loop.next_reseed_q
        ));
      end
      if (u_dut.u_loop.spare_valid_q) begin
        assert (stochastic_legal(u_dut.u_loop.spare_q.stochastic, u_dut.u_loop.spare_q.acc_fmt));
        assert (same_flags(
            u_dut.shape_q[next_at+1'b1].stochastic,
            u_dut.shape_q[next_at+1'b1].reseed,
            u_dut.shape_q[next_at+1'b1].seed,
            u_dut.u_loop.spare_q.stochastic,
            u_dut.u_loop.spare_reseed_q
        ));
      end

      // a command is open until its last write lands, and complete until it is accepted
      assert (u_dut.open_q == u_dut.queued_q + lasts_in_flight());
      assert (u_dut.unaccepted_q == u_dut.count_q);
      assert (u_dut.count_q == u_dut.landed_q + u_dut.open_q);

      // an instruction in flight that does not end its command has the command's last
      // instruction behind it, in flight or still in the loops
      last_ahead = 1'b0;
      for (int unsigned s = 1; s <= STAGE_W; s++) begin
        if (stage_q[s].valid && !stage_q[s].last) begin
          assert (last_ahead || u_dut.u_loop.valid_q);
        end
        last_ahead = last_ahead || (stage_q[s].valid && stage_q[s].last);
      end

      // writes landing, and the writes in flight to every block
      assert (u_dut.write_lands_q == u_dut.land_q);
      assert (u_dut.last_write_lands_q == u_dut.land_last_q);
      assert (u_dut.write_lands_half_q == u_dut.land_half_q);
      assert (u_dut.write_lands_block_q == u_dut.land_block_q);
      assert (u_dut.block_writes_q == u_dut.u_hazard.count_q);
      assert (u_dut.block_fmt_q == u_dut.u_hazard.fmt_q);
      for (int unsigned h = 0; h < ACC_HALVES; h++) begin
        for (int unsigned b = 0; b < ACC_BLOCKS; b++) begin
          assert (COUNT_W'(u_dut.u_hazard.count_q[h][b]) ==
                  count_in_flight(h == 1, ACC_BLOCK_W'(b)));
        end
      end
    end
  end

endmodule
