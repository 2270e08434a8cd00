`include "mxu_assert.svh"

module mxu_combine_align
  import mxu_pkg::*;
  import mxu_math_pkg::*;
(
  input  logic          clk_i,
  input  logic          rst_ni,
  input  logic          valid_i,
  input  combine_ctrl_t ctrl_i,
  input  lane_sum_t     r0_i,
  input  lane_sum_t     r1_i,
  input  sr_rand_t      random_i,
  output logic          valid_o,
  output prep_t         prep_o
);

  localparam int unsigned FP32_LANE_SHIFT = FRAME_FRAC_FP32 - FRAME_FRAC_16;
  localparam logic [SHIFT_W-1:0] MAX_SHIFT = '1;

  typedef logic [FRAME_W-1:0] frame_t;
  typedef logic [LANE_PART_W-1:0] part_t;

  // P1 common lane exponent
  logic                    sum_of_products;
  logic                    p1_wide;
  logic   [LANE_EXP_W-1:0] exp0;
  logic   [LANE_EXP_W-1:0] exp1;
  logic   [LANE_EXP_W-1:0] lane_exp;
  frame_t                  frame0;
  frame_t                  frame1;

  assign sum_of_products = (ctrl_i.op == MOP_MATMUL);
  assign p1_wide         = wide_frame(ctrl_i.acc_fmt, ctrl_i.stochastic);

  // element-wise uses r0 only
  assign exp0            = r0_i.exp;
  assign exp1            = sum_of_products ? r1_i.exp : '0;
  assign lane_exp        = (exp1 > exp0) ? exp1 : exp0;

  // lane sum in frame units
  function automatic frame_t lane_frame(logic [LANE_SUM_W-1:0] sum, logic to_fp32);
    frame_t wide;
    wide = {{(FRAME_W - LANE_SUM_W) {sum[LANE_SUM_W-1]}}, sum};
    return to_fp32 ? (wide << FP32_LANE_SHIFT) : wide;
  endfunction

  assign frame0 = lane_frame($unsigned(r0_i.sum), p1_wide);
  assign frame1 = sum_of_products ? lane_frame($unsigned(r1_i.sum), p1_wide) : '0;

  // a shift of 29 or more leaves nothing of a lane, so 31 stands for all of them
  function automatic logic [SHIFT_W-1:0] capped_distance(logic [LANE_EXP_W-1:0] high,
                                                         logic [LANE_EXP_W-1:0] low);
    logic [LANE_EXP_W-1:0] distance;
    distance = high - low;
    return (distance > LANE_EXP_W'(MAX_SHIFT)) ? MAX_SHIFT : distance[SHIFT_W-1:0];
  endfunction

  // lane floor and round bit
  logic [FRAME_W:0] shifted0;
  logic [FRAME_W:0] shifted1;

  assign shifted0 = $unsigned($signed({frame0, 1'b0}) >>> capped_distance(lane_exp, exp0));
  assign shifted1 = $unsigned($signed({frame1, 1'b0}) >>> capped_distance(lane_exp, exp1));

  logic                           p1_valid_q;
  combine_ctrl_t                  p1_ctrl_q;
  logic          [LANE_EXP_W-1:0] p1_lane_exp_q;
  frame_t                         p1_lane0_q;
  frame_t                         p1_lane1_q;
  logic                           p1_round0_q;
  logic                           p1_round1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_valid_q <= 1'b0;
    end else begin
      p1_valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      p1_ctrl_q     <= ctrl_i;
      p1_lane_exp_q <= lane_exp;
      p1_lane0_q    <= shifted0[FRAME_W:1];
      p1_lane1_q    <= shifted1[FRAME_W:1];
      p1_round0_q   <= shifted0[0];
      p1_round1_q   <= shifted1[0];
    end
  end

  // P2 rounded lane part
  part_t lane_part;

  assign lane_part = {{(LANE_PART_W - FRAME_W){p1_lane0_q[FRAME_W-1]}}, p1_lane0_q}
                   + {{(LANE_PART_W - FRAME_W){p1_lane1_q[FRAME_W-1]}}, p1_lane1_q}
                   + part_t'(p1_round0_q) + part_t'(p1_round1_q);

  // special Dst values depend only on the lane exponent, so their alignment is prepared in P2
  logic                  p2_wide;
  logic                  p2_fp16;
  logic [LANE_EXP_W-1:0] special_exp;
  logic [     MAG_W-1:0] special_narrow;
  logic [     MAG_W-1:0] special_sig;
  logic                  special_major;
  logic [   SHIFT_W-1:0] special_shift;
  logic [       MAG_W:0] special_halves;
  logic [     MAG_W-1:0] special_mag;

  assign p2_wide = wide_frame(p1_ctrl_q.acc_fmt, p1_ctrl_q.stochastic);
  assign p2_fp16 = (p1_ctrl_q.acc_fmt == ACC_FP16);
  assign special_exp = p2_fp16 ? FP16_MAX_EXP : INF_EXP;
  assign special_narrow = p2_fp16 ? MAG_W'(11'h7ff) : (MAG_W'(1) << FRAME_FRAC_16);
  assign special_sig = p2_wide ? (special_narrow << FP32_LANE_SHIFT) : special_narrow;
  assign special_major = (special_exp > p1_lane_exp_q);
  assign special_shift = special_major ? capped_distance(special_exp, p1_lane_exp_q) : '0;
  assign special_halves = {special_sig, 1'b0} >> capped_distance(p1_lane_exp_q, special_exp);
  assign special_mag    = special_major ? special_sig
                        : (special_halves[MAG_W:1] + MAG_W'(special_halves[0]));

  // lanes aligned to a special Dst above them, ties towards +inf
  logic [FRAME_W:0] special_lane0;
  logic [FRAME_W:0] special_lane1;

  assign special_lane0 = $unsigned($signed({p1_lane0_q, 1'b0}) >>> special_shift);
  assign special_lane1 = $unsigned($signed({p1_lane1_q, 1'b0}) >>> special_shift);

  // a forward at distance 1 reads the result now in stage A, which may have the other frame
  prep_t                  p2_prep_q;
  logic  [EXP_DIFF_W-1:0] ahead_limit;
  logic  [EXP_DIFF_W-1:0] fwd_lane_exp;

  assign ahead_limit = EXP_DIFF_W'(p1_lane_exp_q) + EXP_DIFF_W'(frame_frac(
      p2_prep_q.ctrl.acc_fmt, p2_prep_q.ctrl.stochastic
  ));
  assign fwd_lane_exp = ahead_limit - EXP_DIFF_W'(frame_frac(
      p1_ctrl_q.acc_fmt, p1_ctrl_q.stochastic
  ));

  prep_t prep_d;

  always_comb begin
    prep_d                 = '0;
    prep_d.ctrl            = p1_ctrl_q;
    prep_d.lane_exp        = p1_lane_exp_q;
    prep_d.lane_part       = lane_part;
    prep_d.lane0           = p1_lane0_q;
    prep_d.lane1           = p1_lane1_q;
    prep_d.lane_index      = EXP_DIFF_W'(p1_lane_exp_q) + EXP_DIFF_W'(DST_WIN_LOW);
    prep_d.lane_limit      = ahead_limit;
    prep_d.major_limit     = ahead_limit + EXP_DIFF_W'(1'b1);
    prep_d.cap_limit       = ahead_limit + EXP_DIFF_W'(DST_WIN_HIGH);
    prep_d.fwd_lane_exp    = fwd_lane_exp;
    prep_d.fwd_lane_index  = fwd_lane_exp + EXP_DIFF_W'(DST_WIN_LOW);
    prep_d.special_major   = special_major;
    prep_d.special_lane0   = special_lane0[FRAME_W:1];
    prep_d.special_lane1   = special_lane1[FRAME_W:1];
    prep_d.special_carry0  = special_lane0[0];
    prep_d.special_carry1  = special_lane1[0];
    prep_d.special_new_exp = special_major ? special_exp : p1_lane_exp_q;
    prep_d.special_mag     = special_mag;
    prep_d.random          = random_i;
  end

  logic p2_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p2_valid_q <= 1'b0;
    end else begin
      p2_valid_q <= p1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (p1_valid_q) begin
      p2_prep_q <= prep_d;
    end
  end

  assign valid_o = p2_valid_q;
  assign prep_o  = p2_prep_q;

`ifndef SYNTHESIS
  logic int_exp_zero;

  assign int_exp_zero = (r0_i.exp == '0) && (!sum_of_products || (r1_i.exp == '0));
`endif

  `MXU_ASSERT_KNOWN(align_valid_known, valid_i)
  `MXU_ASSERT(align_ctrl_known, valid_i |-> !$isunknown(ctrl_i))
  `MXU_ASSERT(align_int_exp_zero, valid_i && (ctrl_i.opnd_fmt == OPND_INT8) |-> int_exp_zero)

endmodule
