`include "mxu_assert.svh"

module mxu_seq
  import mxu_pkg::*;
#(
  parameter int unsigned ROWS = 8,
  parameter int unsigned INFLIGHT_W = 5,
  localparam int unsigned TILE_W = $clog2(A_TILES),
  localparam int unsigned BLOCK_W = $clog2(B_BLOCKS),
  localparam int unsigned ROW_W = $clog2(KDIM)
) (
  input logic clk_i,
  input logic rst_ni,

  // command handshake
  input  cmd_t  cmd_i,
  input  logic  cmd_start_i,
  output logic  cmd_ready_o,
  output logic  done_valid_o,
  output done_t done_o,
  input  logic  done_ready_i,
  output logic  busy_o,

  // operand file
  output logic               srf_rd_en_o,
  output logic [ TILE_W-1:0] srf_rd_a_tile_o,
  output logic [BLOCK_W-1:0] srf_rd_b_block_o,
  output logic [  ROW_W-1:0] srf_rd_a_row_o,
  input  logic               srf_rd_ready_i,
  output logic               srf_release_o,

  // math pipeline
  output math_issue_t issue_o,
  // the write's format is kept per block at issue instead
  // verilator lint_off UNUSEDSIGNAL
  input  acc_wr_t     acc_wr_i,
  // verilator lint_on UNUSEDSIGNAL
  output math_perf_t  perf_o
);

  // sized for one-instruction commands started every cycle, which hold 13 slots (2 cycles to
  // issue, 9 in the pipeline and 2 until accepted)
  localparam int unsigned DONE_DEPTH = 16;
  localparam int unsigned DONE_PTR_W = $clog2(DONE_DEPTH);
  localparam int unsigned DONE_COUNT_W = DONE_PTR_W + 1;

  // loops and addresses
  logic                      next_valid;
  logic                      next_full;
  logic                      instr_valid;
  math_issue_t               instr;
  logic        [ TILE_W-1:0] a_tile;
  logic        [BLOCK_W-1:0] b_block;
  logic        [  ROW_W-1:0] a_row;
  logic                      instr_release;
  logic                      fire;

  mxu_seq_loop #(
    .ROWS(ROWS)
  ) u_loop (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .cmd_i       (cmd_i),
    .cmd_start_i (cmd_start_i),
    .next_valid_o(next_valid),
    .next_full_o (next_full),
    .valid_o     (instr_valid),
    .instr_o     (instr),
    .a_tile_o    (a_tile),
    .b_block_o   (b_block),
    .a_row_o     (a_row),
    .release_o   (instr_release),
    .advance_i   (fire)
  );

  // landing accumulator writes
  logic                   land_q;
  logic                   land_half_q;
  logic [ACC_BLOCK_W-1:0] land_block_q;
  logic                   land_last_q;
  logic                   query_fmt_change;
  logic                   any_inflight;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      land_q       <= 1'b0;
      land_half_q  <= 1'b0;
      land_block_q <= '0;
      land_last_q  <= 1'b0;
    end else begin
      land_q       <= acc_wr_i.valid;
      land_half_q  <= acc_wr_i.half;
      land_block_q <= acc_wr_i.block;
      land_last_q  <= acc_wr_i.valid && acc_wr_i.last;
    end
  end

  mxu_seq_hazard #(
    .COUNT_W(INFLIGHT_W)
  ) u_hazard (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .issue_i           (fire),
    .issue_half_i      (instr.half),
    .issue_block_i     (instr.block),
    .issue_acc_fmt_i   (instr.acc_fmt),
    .land_i            (land_q),
    .land_half_i       (land_half_q),
    .land_block_i      (land_block_q),
    .query_half_i      (instr.half),
    .query_block_i     (instr.block),
    .query_acc_fmt_i   (instr.acc_fmt),
    .query_fmt_change_o(query_fmt_change),
    .any_inflight_o    (any_inflight)
  );

  // only a dst read is held across a change of accumulator format
  logic bank_wait;
  logic hazard_wait;

  assign bank_wait   = !srf_rd_ready_i;
  assign hazard_wait = !instr.clear && query_fmt_change;
  assign fire        = instr_valid && !bank_wait && !hazard_wait;

  // a stalled first instruction must not seed the generators before it issues
  always_comb begin
    issue_o             = instr;
    issue_o.valid       = fire;
    issue_o.reseed.load = fire && instr.reseed.load;
  end

  assign srf_rd_en_o      = fire;
  assign srf_rd_a_tile_o  = a_tile;
  assign srf_rd_b_block_o = b_block;
  assign srf_rd_a_row_o   = a_row;
  assign srf_release_o    = fire && instr_release;

  // in-order completion
  done_t      [  DONE_DEPTH-1:0] done_q;
  logic       [  DONE_PTR_W-1:0] head_q;
  logic       [  DONE_PTR_W-1:0] tail_q;
  logic       [DONE_COUNT_W-1:0] count_q;
  logic       [DONE_COUNT_W-1:0] landed_q;
  logic                          accept;
  done_t                         done_new;

  // only the head's completion fields feed logic, and the rest is checked below
  // verilator lint_off UNUSEDSIGNAL
  math_cmd_t                     cmd;
  math_spec_t                    spec;
  // verilator lint_on UNUSEDSIGNAL

  assign cmd    = math_cmd_t'(cmd_i);
  assign spec   = math_spec_t'(cmd.head.spec);
  assign accept = done_valid_o && done_ready_i;

  always_comb begin
    done_new          = '0;
    done_new.post_en  = cmd.head.post_en;
    done_new.post_sem = cmd.head.post_sem;
    done_new.irq      = cmd.head.irq;
    done_new.tag      = cmd.head.tag;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q   <= '0;
      head_q   <= '0;
      tail_q   <= '0;
      count_q  <= '0;
      landed_q <= '0;
    end else begin
      if (cmd_start_i) begin
        done_q[tail_q] <= done_new;
        tail_q         <= tail_q + 1'b1;
      end
      if (accept) begin
        head_q <= head_q + 1'b1;
      end
      count_q  <= count_q + DONE_COUNT_W'(cmd_start_i) - DONE_COUNT_W'(accept);
      landed_q <= landed_q + DONE_COUNT_W'(land_last_q) - DONE_COUNT_W'(accept);
    end
  end

  assign done_valid_o = (landed_q != '0);
  assign done_o       = done_q[head_q];
  assign busy_o       = (count_q != '0);
  assign cmd_ready_o  = !next_full && (count_q != DONE_COUNT_W'(DONE_DEPTH));

  // performance events
  always_comb begin
    perf_o              = '0;
    perf_o.active       = instr_valid || next_valid || any_inflight;
    perf_o.issue        = fire;
    perf_o.stall_bank   = instr_valid && bank_wait;
    perf_o.stall_hazard = instr_valid && !bank_wait && hazard_wait;
    perf_o.empty        = perf_o.active && !instr_valid;
  end

  // command handshake
  `MXU_ASSERT_KNOWN(seq_ctrl_known, {cmd_start_i, done_ready_i, srf_rd_ready_i, acc_wr_i.valid})
  `MXU_ASSERT(seq_start_ready, cmd_start_i -> cmd_ready_o)
  `MXU_ASSERT(seq_done_held, $past(done_valid_o && !done_ready_i)
              -> done_valid_o && (done_o == $past(done_o)))
  `MXU_ASSERT(seq_land_expected, land_last_q -> (landed_q < count_q))

  // completion queue
  `MXU_ASSERT(seq_done_count_range, (count_q <= DONE_COUNT_W'(DONE_DEPTH)) && (landed_q <= count_q))
  `MXU_ASSERT(seq_done_pointers, (tail_q - head_q) == DONE_PTR_W'(count_q))

  // every math-active cycle counted once
  logic [3:0] perf_parts;

  assign perf_parts = {perf_o.issue, perf_o.stall_bank, perf_o.stall_hazard, perf_o.empty};

  // commands arrive validated
  logic cmd_counts_legal;
  logic cmd_shape_legal;
  logic cmd_format_legal;

  assign cmd_counts_legal = (cmd.passes inside {[1 : MATH_PASSES_MAX]})
                         && (cmd.m_count inside {[1 : MATH_M_MAX]})
                         && (cmd.n_count inside {[1 : MATH_N_MAX]}) && (cmd.k_steps != '0);

  always_comb begin
    if (spec.op == MOP_MATMUL) begin
      cmd_shape_legal = (32'(cmd.a_base) < A_TILES);
    end else begin
      cmd_shape_legal = (cmd.n_count == 3'd1) && (32'(cmd.a_base) < A_TILES * KDIM / ROWS)
                     && ((spec.op == MOP_ELWMUL) || (cmd.passes == 3'd1));
    end
  end

  assign cmd_format_legal = !cmd.stochastic || (spec.acc_fmt inside {ACC_BF16, ACC_FP16});

  `MXU_ASSERT(seq_cmd_legal, cmd_start_i -> cmd_counts_legal && cmd_shape_legal && cmd_format_legal)

`ifndef SYNTHESIS
  // commands and writes as the ports show them
  localparam int unsigned QUEUED_MAX = 3;
  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned QUEUE_PTR_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned QUEUE_COUNT_W = QUEUE_PTR_W + 1;
  localparam int unsigned STEP_SIZE_W = $bits(cmd.passes) + $bits(cmd.m_count) + $bits(cmd.n_count);
  localparam int unsigned K_STEPS_W = $bits(cmd.k_steps);

  typedef struct packed {
    logic                   release_step;
    logic [STEP_SIZE_W-1:0] step_size;
    logic [K_STEPS_W-1:0]   k_steps;
    logic                   stochastic;
    logic                   reseed;
    sr_state_t              seed;
  } shape_t;

  shape_t                     shape_new;
  shape_t [  QUEUE_DEPTH-1:0] shape_q;
  shape_t                     shape;
  logic   [  QUEUE_PTR_W-1:0] shape_head_q;
  logic   [  QUEUE_PTR_W-1:0] shape_tail_q;
  logic   [QUEUE_COUNT_W-1:0] queued_q;
  logic   [  STEP_SIZE_W-1:0] step_issued_q;
  logic   [    K_STEPS_W-1:0] steps_done_q;
  logic                       step_end;
  logic                       command_end;
  logic                       command_first;
  logic                       write_lands_q;
  logic                       last_write_lands_q;
  logic   [ DONE_COUNT_W-1:0] open_q;
  logic   [ DONE_COUNT_W-1:0] unaccepted_q;

  // instructions per K step, by the loops of the command
  always_comb begin
    shape_new              = '0;
    shape_new.release_step = spec.release_step;
    shape_new.step_size    = STEP_SIZE_W'(cmd.passes) * STEP_SIZE_W'(cmd.m_count);
    if (spec.op == MOP_MATMUL) begin
      shape_new.step_size = shape_new.step_size * STEP_SIZE_W'(cmd.n_count);
    end
    shape_new.k_steps    = cmd.k_steps;
    shape_new.stochastic = cmd.stochastic;
    shape_new.reseed     = cmd.reseed;
    shape_new.seed       = cmd.seed;
  end

  assign shape         = shape_q[shape_head_q];
  assign step_end      = (step_issued_q == shape.step_size - 1'b1);
  assign command_end   = step_end && (steps_done_q == shape.k_steps - 1'b1);
  assign command_first = (step_issued_q == '0) && (steps_done_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shape_q            <= '0;
      shape_head_q       <= '0;
      shape_tail_q       <= '0;
      queued_q           <= '0;
      step_issued_q      <= '0;
      steps_done_q       <= '0;
      write_lands_q      <= 1'b0;
      last_write_lands_q <= 1'b0;
      open_q             <= '0;
      unaccepted_q       <= '0;
    end else begin
      // started commands not yet fully issued
      if (cmd_start_i) begin
        shape_q[shape_tail_q] <= shape_new;
        shape_tail_q          <= shape_tail_q + 1'b1;
      end
      if (issue_o.valid) begin
        step_issued_q <= step_end ? '0 : step_issued_q + 1'b1;
        if (step_end) begin
          steps_done_q <= command_end ? '0 : steps_done_q + 1'b1;
        end
        if (command_end) begin
          shape_head_q <= shape_head_q + 1'b1;
        end
      end
      queued_q <= queued_q + QUEUE_COUNT_W'(cmd_start_i)
                - QUEUE_COUNT_W'(issue_o.valid && command_end);

      // writes land a cycle after their request
      write_lands_q <= acc_wr_i.valid;
      last_write_lands_q <= acc_wr_i.valid && acc_wr_i.last;

      // started, complete and accepted commands
      open_q <= open_q + DONE_COUNT_W'(cmd_start_i) - DONE_COUNT_W'(last_write_lands_q);
      unaccepted_q <= unaccepted_q + DONE_COUNT_W'(cmd_start_i)
                    - DONE_COUNT_W'(done_valid_o && done_ready_i);
    end
  end

  // writes in flight per accumulator block, and the format of the newest
  logic                                                       write_lands_half_q;
  logic     [ACC_BLOCK_W-1:0]                                 write_lands_block_q;
  logic     [ ACC_HALVES-1:0][ACC_BLOCKS-1:0][INFLIGHT_W-1:0] block_writes_d;
  logic     [ ACC_HALVES-1:0][ACC_BLOCKS-1:0][INFLIGHT_W-1:0] block_writes_q;
  acc_fmt_e [ ACC_HALVES-1:0][ACC_BLOCKS-1:0]                 block_fmt_q;
  logic                                                       format_wait;

  always_comb begin
    block_writes_d = block_writes_q;
    if (issue_o.valid) begin
      block_writes_d[issue_o.half][issue_o.block] += 1'b1;
    end
    if (write_lands_q) begin
      block_writes_d[write_lands_half_q][write_lands_block_q] -= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_lands_half_q  <= 1'b0;
      write_lands_block_q <= '0;
      block_writes_q      <= '0;
      block_fmt_q         <= '0;
    end else begin
      write_lands_half_q  <= acc_wr_i.half;
      write_lands_block_q <= acc_wr_i.block;
      block_writes_q      <= block_writes_d;
      if (issue_o.valid) begin
        block_fmt_q[issue_o.half][issue_o.block] <= issue_o.acc_fmt;
      end
    end
  end

  // a dst read of the waiting instruction behind a newest write of another format
  assign format_wait = instr_valid && !instr.clear
                    && (block_writes_q[instr.half][instr.block] != '0)
                    && (block_fmt_q[instr.half][instr.block] != instr.acc_fmt);

  // at most one performance event per cycle
  logic perf_one_event;

  assign perf_one_event = ($countones(perf_parts) <= 1);
`endif

  // room and completions
  `MXU_ASSERT(seq_start_room,
              cmd_ready_o -> (32'(queued_q) < QUEUED_MAX) && (32'(unaccepted_q) < DONE_DEPTH))
  `MXU_ASSERT(seq_done_started, done_valid_o -> (unaccepted_q != open_q))
  `MXU_ASSERT(seq_busy_started, busy_o == (unaccepted_q != '0))

  // issue rules
  `MXU_ASSERT(seq_issue_started, issue_o.valid -> (queued_q != '0))
  `MXU_ASSERT(seq_issue_last, issue_o.valid && (queued_q != '0) -> (issue_o.last == command_end))
  `MXU_ASSERT(seq_issue_reads, srf_rd_en_o == issue_o.valid)
  `MXU_ASSERT(seq_read_ready, issue_o.valid -> srf_rd_ready_i)
  `MXU_ASSERT(seq_release_step_end,
              srf_release_o == (issue_o.valid && step_end && shape.release_step))

  // rounding flags of the command at the head
  `MXU_ASSERT(seq_issue_stochastic, issue_o.valid -> (issue_o.stochastic == shape.stochastic))
  `MXU_ASSERT(seq_issue_stochastic_format,
              issue_o.valid && issue_o.stochastic -> (issue_o.acc_fmt inside {ACC_BF16, ACC_FP16}))
  `MXU_ASSERT(seq_issue_reseed_first,
              issue_o.reseed.load == (issue_o.valid && command_first && shape.reseed))
  `MXU_ASSERT(seq_issue_reseed_seed, issue_o.reseed.load -> (issue_o.reseed.seed == shape.seed))

  // performance events
  `MXU_ASSERT(seq_perf_active, perf_o.active == (open_q != '0))
  `MXU_ASSERT(seq_perf_issue, perf_o.issue == issue_o.valid)
  `MXU_ASSERT(seq_perf_bank, perf_o.stall_bank -> !srf_rd_ready_i)
  `MXU_ASSERT(seq_perf_hazard, perf_o.stall_hazard == (format_wait && srf_rd_ready_i))
  `MXU_ASSERT(seq_perf_partition, perf_one_event && ((perf_parts != '0) == (open_q != '0)))

endmodule
