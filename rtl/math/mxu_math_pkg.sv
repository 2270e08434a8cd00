package mxu_math_pkg;

  import mxu_pkg::*;

  // pipeline depths
  localparam int unsigned LANE_LATENCY = 4;
  localparam int unsigned COMBINE_PREP_STAGES = 2;
  localparam int unsigned COMBINE_LATENCY = COMBINE_PREP_STAGES + 2;
  // stage I to stage W
  localparam int unsigned MATH_LATENCY = 1 + LANE_LATENCY + COMBINE_LATENCY;
  // issue to accumulator read
  localparam int unsigned ACC_RD_OFFSET = 1 + LANE_LATENCY + COMBINE_PREP_STAGES - ACC_RD_LATENCY;

  // forwarding distances
  localparam int unsigned FWD_DISTANCES = 4;
  localparam int unsigned FWD_DIST_W = $clog2(FWD_DISTANCES + 1);

  // lane widths
  localparam int unsigned EXP_SUM_W = 9;
  localparam int unsigned PRODUCT_W = 16;
  localparam int unsigned TERM_W = LANE_SUM_W;
  localparam int unsigned SHIFT_W = 5;
  localparam int unsigned LANE_EXP_W = 9;

  // combiner widths
  localparam int unsigned FRAME_W = 30;
  localparam int unsigned LANE_PART_W = 32;
  localparam int unsigned MAG_W = 30;
  localparam int unsigned TOP_W = 5;
  localparam int unsigned SUM_W = 34;
  localparam int unsigned ACC_VALUE_W = 32;
  localparam int unsigned EXP_DIFF_W = 11;

  // Dst window of stage A, at an index of WIN_LOW a term stays in place
  localparam int unsigned DST_WIN_LOW = 23;
  localparam int unsigned DST_WIN_HIGH = 31;

  // frame and significand bits
  localparam int unsigned FRAME_FRAC_FP32 = 23;
  localparam int unsigned FRAME_FRAC_16 = 10;
  localparam int unsigned SIG_BITS_FP32 = 24;
  localparam int unsigned SIG_BITS_BF16 = 8;
  localparam int unsigned SIG_BITS_FP16 = 11;

  // highest leading one of a floating-point sum, and the highest round position below it
  localparam int unsigned MAG_TOP = 28;
  localparam int unsigned ROUND_POS_MAX = MAG_TOP - SIG_BITS_BF16;

  // special Dst exponents
  localparam logic [LANE_EXP_W-1:0] INF_EXP = 9'd255;
  localparam logic [LANE_EXP_W-1:0] FP16_MAX_EXP = 9'd31;

  // combiner control
  typedef struct packed {
    math_op_e  op;
    opnd_fmt_e opnd_fmt;
    acc_fmt_e  acc_fmt;
    logic      clear;
    logic      stochastic;
  } combine_ctrl_t;

  // P stages to stage A
  typedef struct packed {
    combine_ctrl_t          ctrl;
    logic [LANE_EXP_W-1:0]  lane_exp;
    logic [LANE_PART_W-1:0] lane_part;
    logic [FRAME_W-1:0]     lane0;
    logic [FRAME_W-1:0]     lane1;
    logic [EXP_DIFF_W-1:0]  lane_index;
    logic [EXP_DIFF_W-1:0]  lane_limit;
    logic [EXP_DIFF_W-1:0]  major_limit;
    logic [EXP_DIFF_W-1:0]  cap_limit;
    logic [EXP_DIFF_W-1:0]  fwd_lane_exp;
    logic [EXP_DIFF_W-1:0]  fwd_lane_index;
    logic                   special_major;
    logic [LANE_EXP_W-1:0]  special_new_exp;
    logic [MAG_W-1:0]       special_mag;
    logic [FRAME_W-1:0]     special_lane0;
    logic [FRAME_W-1:0]     special_lane1;
    logic                   special_carry0;
    logic                   special_carry1;
    sr_rand_t               random;
  } prep_t;

  // lane controls of one row
  typedef struct packed {
    math_op_e           op;
    opnd_fmt_e          opnd_fmt;
    acc_fmt_e           acc_fmt;
    logic [PHASE_W-1:0] phase;
  } lane_ctrl_t;

  // forward select controls
  typedef struct packed {
    logic any;
    logic fresh;
  } hold_t;

  typedef struct packed {
    logic held;
    logic result;
    logic ram;
  } sel_t;

  // control pipeline entry
  typedef struct packed {
    math_op_e               op;
    opnd_fmt_e              opnd_fmt;
    acc_fmt_e               acc_fmt;
    logic [PHASE_W-1:0]     phase;
    logic                   clear;
    logic                   half;
    logic [ACC_BLOCK_W-1:0] block;
    logic                   last;
    logic                   stochastic;
    sr_seed_t               reseed;
  } math_stage_t;

  // stage A result
  typedef struct packed {
    combine_ctrl_t          ctrl;
    sr_rand_t               random;
    logic                   sign;
    logic [LANE_EXP_W-1:0]  exp;
    logic [ACC_VALUE_W-1:0] value;
    logic                   sat;
  } accum_t;

  // stochastic rounding aligns at the fp32 frame
  function automatic logic wide_frame(acc_fmt_e fmt, logic stochastic);
    return (fmt == ACC_FP32) || stochastic;
  endfunction

  function automatic logic [TOP_W-1:0] frame_frac(acc_fmt_e fmt, logic stochastic);
    return wide_frame(fmt, stochastic) ? TOP_W'(FRAME_FRAC_FP32) : TOP_W'(FRAME_FRAC_16);
  endfunction

  // carry out of a + b, the stochastic round-up decision
  function automatic logic carry_out(sr_rand_t a, sr_rand_t b);
    logic [SR_RAND_W:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    return sum[SR_RAND_W];
  endfunction

  // smear below the leading one
  function automatic logic [MAG_W-1:0] smear(logic [MAG_W-1:0] value);
    logic [MAG_W-1:0] result;
    result = value;
    for (int unsigned step = 1; step < MAG_W; step = step * 2) begin
      result = result | (result >> step);
    end
    return result;
  endfunction

  // leading one position
  function automatic logic [TOP_W-1:0] lead_one(logic [MAG_W-1:0] value);
    logic [31:0]      padded;
    logic [15:0]      any1;
    logic [15:0]      pos1;
    logic [ 7:0]      any2;
    logic [ 7:0][1:0] pos2;
    logic [ 3:0]      any3;
    logic [ 3:0][2:0] pos3;
    logic [ 1:0]      any4;
    logic [ 1:0][3:0] pos4;
    padded = 32'(value);
    for (int i = 0; i < 16; i++) begin
      any1[i] = padded[2*i+1] | padded[2*i];
      pos1[i] = padded[2*i+1];
    end
    for (int i = 0; i < 8; i++) begin
      any2[i] = any1[2*i+1] | any1[2*i];
      pos2[i] = any1[2*i+1] ? {1'b1, pos1[2*i+1]} : {1'b0, pos1[2*i]};
    end
    for (int i = 0; i < 4; i++) begin
      any3[i] = any2[2*i+1] | any2[2*i];
      pos3[i] = any2[2*i+1] ? {1'b1, pos2[2*i+1]} : {1'b0, pos2[2*i]};
    end
    for (int i = 0; i < 2; i++) begin
      any4[i] = any3[2*i+1] | any3[2*i];
      pos4[i] = any3[2*i+1] ? {1'b1, pos3[2*i+1]} : {1'b0, pos3[2*i]};
    end
    if (any4[1]) begin
      return {1'b1, pos4[1]};
    end else if (any4[0]) begin
      return {1'b0, pos4[0]};
    end else begin
      return '0;
    end
  endfunction

endpackage
