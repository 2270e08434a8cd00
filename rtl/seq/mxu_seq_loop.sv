`include "mxu_assert.svh"

module mxu_seq_loop
  import mxu_pkg::*;
#(
  parameter int unsigned ROWS = 8,
  localparam int unsigned TILE_W = $clog2(A_TILES),
  localparam int unsigned BLOCK_W = $clog2(B_BLOCKS),
  localparam int unsigned ROW_W = $clog2(KDIM)
) (
  input logic clk_i,
  input logic rst_ni,

  // command capture
  input  cmd_t cmd_i,
  input  logic cmd_start_i,
  output logic next_valid_o,
  output logic next_full_o,

  // loop head instruction
  output logic                      valid_o,
  output math_issue_t               instr_o,
  output logic        [ TILE_W-1:0] a_tile_o,
  output logic        [BLOCK_W-1:0] b_block_o,
  output logic        [  ROW_W-1:0] a_row_o,
  output logic                      release_o,
  input  logic                      advance_i
);

  // element-wise A sub-blocks
  localparam int unsigned SUB_BLOCKS = A_TILES * KDIM / ROWS;
  localparam int unsigned SUB_W = $clog2(SUB_BLOCKS);
  localparam int unsigned ROW_SHIFT = $clog2(ROWS);
  localparam int unsigned PASS_W = $clog2(MATH_PASSES_MAX);
  localparam int unsigned M_W = $clog2(MATH_M_MAX);
  localparam int unsigned N_W = $clog2(MATH_N_MAX);
  localparam int unsigned STEP_W = 16;

  if ((ROWS & (ROWS - 1)) != 0 || ROWS > KDIM) begin : g_rows_check
    $error("ROWS must be a power of two no larger than %0d", KDIM);
  end

  typedef struct packed {
    math_op_e               op;
    opnd_fmt_e              opnd_fmt;
    acc_fmt_e               acc_fmt;
    logic                   clear;
    logic                   release_step;
    logic                   half;
    logic                   stochastic;
    logic                   elementwise;
    logic [PASS_W-1:0]      pass_last;
    logic [M_W-1:0]         m_last;
    logic [N_W-1:0]         n_last;
    logic [STEP_W-1:0]      step_last;
    logic [SUB_W-1:0]       a_base;
    logic [SUB_W-1:0]       a_stride;
    logic [BLOCK_W-1:0]     b_base;
    logic [BLOCK_W-1:0]     b_stride;
    logic [ACC_BLOCK_W-1:0] acc_base;
    logic [ACC_BLOCK_W-1:0] m_stride;
    logic [ACC_BLOCK_W-1:0] n_stride;
  } loop_cfg_t;

  // decode, reserved bits ignored
  // verilator lint_off UNUSEDSIGNAL
  math_cmd_t  cmd;
  // verilator lint_on UNUSEDSIGNAL
  math_spec_t spec;
  loop_cfg_t  next_d;
  sr_seed_t   reseed_d;

  assign cmd  = math_cmd_t'(cmd_i);
  assign spec = math_spec_t'(cmd.head.spec);

  always_comb begin
    next_d.op           = spec.op;
    next_d.opnd_fmt     = spec.opnd_fmt;
    next_d.acc_fmt      = spec.acc_fmt;
    next_d.clear        = spec.clear;
    next_d.release_step = spec.release_step;
    next_d.half         = cmd.half;
    next_d.stochastic   = cmd.stochastic;
    next_d.elementwise  = (spec.op != MOP_MATMUL);
    next_d.pass_last    = PASS_W'(cmd.passes - 1'b1);
    next_d.m_last       = M_W'(cmd.m_count - 1'b1);
    next_d.n_last       = next_d.elementwise ? '0 : N_W'(cmd.n_count - 1'b1);
    next_d.step_last    = cmd.k_steps - 1'b1;
    next_d.a_base       = cmd.a_base[SUB_W-1:0];
    next_d.a_stride     = cmd.a_stride[SUB_W-1:0];
    next_d.b_base       = cmd.b_base;
    next_d.b_stride     = cmd.b_stride;
    next_d.acc_base     = cmd.acc_base;
    next_d.m_stride     = cmd.m_stride;
    next_d.n_stride     = cmd.n_stride;
  end

  assign reseed_d.load = cmd.reseed;
  assign reseed_d.seed = cmd.seed;

  // two commands wait behind the loops, so one-instruction commands issue back to back
  // although a start takes a cycle to arrive
  logic      next_valid_q;
  loop_cfg_t next_q;
  sr_seed_t  next_reseed_q;
  logic      spare_valid_q;
  loop_cfg_t spare_q;
  sr_seed_t  spare_reseed_q;
  logic      load;
  logic      next_from_spare;
  logic      next_from_start;
  logic      spare_from_start;

  assign next_from_spare  = load && spare_valid_q;
  assign next_from_start  = cmd_start_i && (load ? !spare_valid_q : !next_valid_q);
  assign spare_from_start = cmd_start_i && !load && next_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_valid_q  <= 1'b0;
      next_q        <= '0;
      spare_valid_q <= 1'b0;
      spare_q       <= '0;
    end else begin
      if (next_from_spare) begin
        next_q <= spare_q;
      end else if (next_from_start) begin
        next_q <= next_d;
      end
      if (next_from_spare || next_from_start) begin
        next_valid_q <= 1'b1;
      end else if (load) begin
        next_valid_q <= 1'b0;
      end

      if (spare_from_start) begin
        spare_q       <= next_d;
        spare_valid_q <= 1'b1;
      end else if (next_from_spare) begin
        spare_valid_q <= 1'b0;
      end
    end
  end

  // a seed is written only by a command that reseeds, so the issued seed rarely toggles
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_reseed_q  <= '0;
      spare_reseed_q <= '0;
    end else begin
      if (next_from_spare) begin
        next_reseed_q.load <= spare_reseed_q.load;
        if (spare_reseed_q.load) begin
          next_reseed_q.seed <= spare_reseed_q.seed;
        end
      end else if (next_from_start) begin
        next_reseed_q.load <= reseed_d.load;
        if (reseed_d.load) begin
          next_reseed_q.seed <= reseed_d.seed;
        end
      end
      if (spare_from_start) begin
        spare_reseed_q.load <= reseed_d.load;
        if (reseed_d.load) begin
          spare_reseed_q.seed <= reseed_d.seed;
        end
      end
    end
  end

  assign next_valid_o = next_valid_q;
  assign next_full_o  = spare_valid_q;

  // loop state
  logic                        valid_d;
  logic                        valid_q;
  loop_cfg_t                   cfg_d;
  loop_cfg_t                   cfg_q;
  logic      [        N_W-1:0] n_d;
  logic      [        N_W-1:0] n_q;
  logic      [        M_W-1:0] m_d;
  logic      [        M_W-1:0] m_q;
  logic      [     PASS_W-1:0] pass_d;
  logic      [     PASS_W-1:0] pass_q;
  logic      [     STEP_W-1:0] steps_left_d;
  logic      [     STEP_W-1:0] steps_left_q;
  logic                        first_d;
  logic                        first_q;
  sr_seed_t                    reseed_q;
  logic      [      SUB_W-1:0] a_d;
  logic      [      SUB_W-1:0] a_q;
  logic      [    BLOCK_W-1:0] b_d;
  logic      [    BLOCK_W-1:0] b_q;
  logic      [ACC_BLOCK_W-1:0] acc_row_d;
  logic      [ACC_BLOCK_W-1:0] acc_row_q;
  logic      [ACC_BLOCK_W-1:0] acc_d;
  logic      [ACC_BLOCK_W-1:0] acc_q;

  // loop ends
  logic                        wrap_n;
  logic                        wrap_m;
  logic                        wrap_pass;
  logic                        wrap_step;
  logic                        end_pass;
  logic                        end_step;
  logic                        end_cmd;
  logic                        a_wrap;

  assign wrap_n    = (n_q == cfg_q.n_last);
  assign wrap_m    = (m_q == cfg_q.m_last);
  assign wrap_pass = (pass_q == cfg_q.pass_last);
  assign wrap_step = (steps_left_q == '0);
  assign end_pass  = wrap_n && wrap_m;
  assign end_step  = end_pass && wrap_pass;
  assign end_cmd   = end_step && wrap_step;

  // A address wrap
  assign a_wrap    = cfg_q.elementwise ? wrap_m : wrap_n;

  assign load      = next_valid_q && (!valid_q || (advance_i && end_cmd));

  always_comb begin
    valid_d      = valid_q;
    cfg_d        = cfg_q;
    n_d          = n_q;
    m_d          = m_q;
    pass_d       = pass_q;
    steps_left_d = steps_left_q;
    first_d      = first_q;
    a_d          = a_q;
    b_d          = b_q;
    acc_row_d    = acc_row_q;
    acc_d        = acc_q;

    if (load) begin
      valid_d      = 1'b1;
      cfg_d        = next_q;
      n_d          = '0;
      m_d          = '0;
      pass_d       = '0;
      steps_left_d = next_q.step_last;
      first_d      = 1'b1;
      a_d          = next_q.a_base;
      b_d          = next_q.b_base;
      acc_row_d    = next_q.acc_base;
      acc_d        = next_q.acc_base;
    end else if (advance_i) begin
      if (end_cmd) begin
        valid_d = 1'b0;
      end

      // n loop
      n_d   = wrap_n ? '0 : n_q + 1'b1;
      acc_d = acc_q + cfg_q.n_stride;
      a_d   = a_wrap ? cfg_q.a_base : a_q + cfg_q.a_stride;

      // m loop
      if (wrap_n) begin
        m_d       = wrap_m ? '0 : m_q + 1'b1;
        b_d       = wrap_m ? cfg_q.b_base : b_q + cfg_q.b_stride;
        acc_row_d = wrap_m ? cfg_q.acc_base : acc_row_q + cfg_q.m_stride;
        acc_d     = acc_row_d;
      end

      // pass and step loops
      if (end_pass) begin
        pass_d  = wrap_pass ? '0 : pass_q + 1'b1;
        first_d = 1'b0;
      end
      if (end_step) begin
        steps_left_d = steps_left_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q      <= 1'b0;
      cfg_q        <= '0;
      n_q          <= '0;
      m_q          <= '0;
      pass_q       <= '0;
      steps_left_q <= '0;
      first_q      <= 1'b0;
      a_q          <= '0;
      b_q          <= '0;
      acc_row_q    <= '0;
      acc_q        <= '0;
    end else begin
      valid_q      <= valid_d;
      cfg_q        <= cfg_d;
      n_q          <= n_d;
      m_q          <= m_d;
      pass_q       <= pass_d;
      steps_left_q <= steps_left_d;
      first_q      <= first_d;
      a_q          <= a_d;
      b_q          <= b_d;
      acc_row_q    <= acc_row_d;
      acc_q        <= acc_d;
    end
  end

  // the reseed rides on the first instruction only
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reseed_q <= '0;
    end else begin
      if (load) begin
        reseed_q.load <= next_reseed_q.load;
        if (next_reseed_q.load) begin
          reseed_q.seed <= next_reseed_q.seed;
        end
      end else if (advance_i) begin
        reseed_q.load <= 1'b0;
      end
    end
  end

  // instruction outputs
  assign valid_o = valid_q;

  always_comb begin
    instr_o            = '0;
    instr_o.valid      = valid_q;
    instr_o.op         = cfg_q.op;
    instr_o.opnd_fmt   = cfg_q.opnd_fmt;
    instr_o.acc_fmt    = cfg_q.acc_fmt;
    instr_o.phase      = pass_q;
    instr_o.clear      = cfg_q.clear && first_q;
    instr_o.half       = cfg_q.half;
    instr_o.block      = acc_q;
    instr_o.last       = end_cmd;
    instr_o.stochastic = cfg_q.stochastic;
    instr_o.reseed     = reseed_q;
  end

  // an element-wise sub-block number holds the tile above the row group
  assign a_tile_o  = cfg_q.elementwise ? a_q[SUB_W-1-:TILE_W] : a_q[TILE_W-1:0];
  assign a_row_o   = cfg_q.elementwise ? ROW_W'(a_q) << ROW_SHIFT : '0;
  assign b_block_o = b_q;
  assign release_o = end_step && cfg_q.release_step;

  `MXU_ASSERT(seq_loop_start_free, cmd_start_i -> !spare_valid_q)
  `MXU_ASSERT(seq_loop_spare_behind_next, spare_valid_q -> next_valid_q)
  `MXU_ASSERT(seq_loop_advance_valid, advance_i -> valid_q)
  `MXU_ASSERT(seq_loop_n_range, valid_q -> (n_q <= cfg_q.n_last))
  `MXU_ASSERT(seq_loop_m_range, valid_q -> (m_q <= cfg_q.m_last))
  `MXU_ASSERT(seq_loop_pass_range, valid_q -> (pass_q <= cfg_q.pass_last))
  `MXU_ASSERT(seq_loop_reseed_valid, reseed_q.load -> valid_q)
  `MXU_ASSERT(
      seq_loop_reseed_first,
      reseed_q.load -> (pass_q == '0) && (n_q == '0) && (m_q == '0) && (steps_left_q == cfg_q.step_last))

endmodule
