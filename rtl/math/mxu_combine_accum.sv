`include "mxu_assert.svh"

module mxu_combine_accum
  import mxu_pkg::*;
  import mxu_math_pkg::*;
(
  input  logic   clk_i,
  input  logic   rst_ni,
  input  logic   valid_i,
  input  prep_t  prep_i,
  input  slot_t  dst_i,
  input  logic   dst_fwd_i,
  output logic   valid_o,
  output accum_t accum_o
);

  // one window shift places the Dst term. index 23 keeps it in place, lower indices shift it
  // left, higher ones right, and 54 clears it
  localparam int unsigned WIN_LOW = DST_WIN_LOW;
  localparam int unsigned WIN_HIGH = DST_WIN_HIGH;
  localparam int unsigned WIN_W = WIN_HIGH + MAG_W + WIN_LOW;
  localparam int unsigned INDEX_W = 6;
  localparam int unsigned MAX_INDEX = WIN_LOW + WIN_HIGH;
  localparam int unsigned POS_W = 32;

  typedef logic signed [EXP_DIFF_W-1:0] diff_t;
  typedef logic [SUM_W-1:0] sum_t;
  typedef logic [POS_W-1:0] pos_t;
  typedef logic [ACC_VALUE_W-1:0] value_t;

  localparam pos_t POS_ONE = pos_t'(1);
  localparam value_t FP_MAG_LIMIT = value_t'(1) << 29;

  logic               valid_q;
  accum_t             accum_q;

  // mode decode
  logic               fp32;
  logic               bf16;
  logic               fp16;
  logic               is_int;
  logic               stochastic;
  logic   [TOP_W-1:0] frac;
  logic   [TOP_W-1:0] fwd_frac;

  assign fp32       = (prep_i.ctrl.acc_fmt == ACC_FP32);
  assign bf16       = (prep_i.ctrl.acc_fmt == ACC_BF16);
  assign fp16       = (prep_i.ctrl.acc_fmt == ACC_FP16);
  assign is_int     = (prep_i.ctrl.acc_fmt == ACC_INT32);
  assign stochastic = prep_i.ctrl.stochastic;
  assign frac       = frame_frac(prep_i.ctrl.acc_fmt, prep_i.ctrl.stochastic);
  assign fwd_frac   = frame_frac(accum_q.ctrl.acc_fmt, accum_q.ctrl.stochastic);

  // previous result rounding
  logic [MAG_W-1:0] fwd_mag;
  logic [MAG_W-1:0] fwd_ones;
  logic [MAG_W-1:0] below_lsb;
  logic [MAG_W-1:0] below_round;
  logic [MAG_W-1:0] to_lsb;
  logic [MAG_W-1:0] lsb_onehot;
  logic [MAG_W-1:0] round_onehot;
  logic [MAG_W-1:0] fwd_up;
  logic             fwd_round_bit;
  logic             fwd_kept_ones;
  logic             fwd_carry;
  logic [TOP_W-1:0] fwd_top;
  logic [MAG_W-1:0] fwd_kept;

  assign fwd_mag  = accum_q.value[MAG_W-1:0];
  assign fwd_ones = smear(fwd_mag);

  always_comb begin
    if (fp32) begin
      to_lsb      = fwd_ones >> (SIG_BITS_FP32 - 1);
      below_lsb   = fwd_ones >> SIG_BITS_FP32;
      below_round = fwd_ones >> (SIG_BITS_FP32 + 1);
    end else if (bf16) begin
      to_lsb      = fwd_ones >> (SIG_BITS_BF16 - 1);
      below_lsb   = fwd_ones >> SIG_BITS_BF16;
      below_round = fwd_ones >> (SIG_BITS_BF16 + 1);
    end else begin
      to_lsb      = fwd_ones >> (SIG_BITS_FP16 - 1);
      below_lsb   = fwd_ones >> SIG_BITS_FP16;
      below_round = fwd_ones >> (SIG_BITS_FP16 + 1);
    end
  end

  assign lsb_onehot    = to_lsb & ~below_lsb;
  assign round_onehot  = below_lsb & ~below_round;
  assign fwd_round_bit = |(round_onehot & (accum_q.ctrl.stochastic ? fwd_up : fwd_mag));
  assign fwd_kept_ones = ~|(~fwd_mag & fwd_ones & ~below_lsb);
  assign fwd_carry     = fwd_round_bit && fwd_kept_ones;
  assign fwd_top       = lead_one(fwd_mag);
  assign fwd_kept      = fwd_mag & ~below_lsb;

  // stochastic round-up at every possible round position, beside the smear so that the
  // round position only selects one of them
  for (genvar p = 0; p < MAG_W; p++) begin : g_up
    if (p >= SR_RAND_W - 1 && p <= ROUND_POS_MAX) begin : g_full
      assign fwd_up[p] = carry_out(fwd_mag[p-:SR_RAND_W], accum_q.random);
    end else if (p < SR_RAND_W - 1) begin : g_padded
      assign fwd_up[p] = carry_out({fwd_mag[p:0], (SR_RAND_W - p - 1)'(0)}, accum_q.random);
    end else begin : g_never
      assign fwd_up[p] = 1'b0;
    end
  end

  // forwarded exponent distances
  diff_t fwd_to_exp;
  diff_t fwd_to_lanes;
  diff_t fwd_to_major;
  diff_t fwd_to_cap;
  diff_t fwd_minor_shift;
  diff_t fwd_minor_index;

  assign fwd_to_exp      = diff_t'(fwd_frac) - diff_t'(accum_q.exp);
  assign fwd_to_lanes    = diff_t'(prep_i.lane_limit) - diff_t'(accum_q.exp);
  assign fwd_to_major    = diff_t'(prep_i.major_limit) - diff_t'(accum_q.exp);
  assign fwd_to_cap      = diff_t'(prep_i.cap_limit) - diff_t'(accum_q.exp);
  assign fwd_minor_shift = diff_t'(prep_i.fwd_lane_exp) - diff_t'(accum_q.exp);
  assign fwd_minor_index = diff_t'(prep_i.fwd_lane_index) - diff_t'(accum_q.exp);

  // shifts past 31 leave nothing of a term, so 31 stands for all of them
  function automatic logic [SHIFT_W-1:0] capped_shift(diff_t amount);
    if (amount > diff_t'(WIN_HIGH)) begin
      return SHIFT_W'(WIN_HIGH);
    end else begin
      return SHIFT_W'($unsigned(amount));
    end
  endfunction

  // window index at lane exponent, from the lane index prepared in P2
  function automatic logic [INDEX_W-1:0] minor_index(diff_t index);
    if (index < 0) begin
      return '0;
    end else if (index > diff_t'(MAX_INDEX)) begin
      return INDEX_W'(MAX_INDEX);
    end else begin
      return INDEX_W'($unsigned(index));
    end
  endfunction

  // compares read the smeared magnitude at positions known early for both carry values, so
  // the late round carry only selects at the end
  function automatic logic at_least(logic [MAG_W-1:0] ones, diff_t position);
    if (position <= 0) begin
      return ones[0];
    end else if (position >= diff_t'(MAG_W)) begin
      return 1'b0;
    end else begin
      return ones[$unsigned(position[TOP_W-1:0])];
    end
  endfunction

  localparam diff_t OVERFLOW_EXP = diff_t'(255);
  localparam diff_t CLAMP_EXP = diff_t'(32);

  logic fwd_major_base;
  logic fwd_major;
  logic fwd_flush;
  logic fwd_overflow;
  logic fwd_clamp;
  logic fwd_cap;

  always_comb begin
    fwd_major_base = at_least(fwd_ones, fwd_to_major);
    fwd_cap        = at_least(fwd_ones, fwd_to_cap);
    if (fwd_carry) begin
      fwd_major    = at_least(fwd_ones, fwd_to_lanes);
      fwd_flush    = !at_least(fwd_ones, fwd_to_exp);
      fwd_overflow = at_least(fwd_ones, fwd_to_exp + OVERFLOW_EXP - 1);
      fwd_clamp    = at_least(fwd_ones, fwd_to_exp + CLAMP_EXP - 1);
    end else begin
      fwd_major    = fwd_major_base;
      fwd_flush    = !at_least(fwd_ones, fwd_to_exp + 1);
      fwd_overflow = at_least(fwd_ones, fwd_to_exp + OVERFLOW_EXP);
      fwd_clamp    = at_least(fwd_ones, fwd_to_exp + CLAMP_EXP);
    end
  end

  // shift amounts before the round carry, which only selects after the shifters
  logic [   SHIFT_W-1:0] fwd_shift_base;
  logic [   SHIFT_W-1:0] fwd_shift;
  logic [   INDEX_W-1:0] fwd_index_base;
  logic [   INDEX_W-1:0] fwd_index;
  logic [LANE_EXP_W-1:0] fwd_exp_base;
  logic [LANE_EXP_W-1:0] fwd_major_exp;
  logic                  fwd_power;

  assign fwd_shift_base = fwd_top - SHIFT_W'($unsigned(fwd_to_lanes));
  assign fwd_shift      = fwd_cap ? SHIFT_W'(WIN_HIGH) : fwd_shift_base;
  assign fwd_index_base = INDEX_W'(fwd_top) + INDEX_W'(WIN_LOW) - INDEX_W'(frac);
  assign fwd_index      = fwd_major_base ? fwd_index_base : minor_index(fwd_minor_index);
  assign fwd_exp_base   = LANE_EXP_W'(fwd_top) - LANE_EXP_W'($unsigned(fwd_to_exp));
  assign fwd_major_exp  = fwd_exp_base + LANE_EXP_W'(fwd_carry);

  // a carry that leaves the result major makes it the power of two at the frame's top, and
  // the lanes then shift one place further. otherwise the kept bits are placed and the
  // round bit enters the adder, carry or not
  assign fwd_power      = fwd_carry && fwd_major;

  // below its round position, the pending round bit and the alignment round are applied
  // together, ties away on the rounded magnitude
  logic               fwd_right;
  logic [SHIFT_W-1:0] fwd_count;
  logic [  POS_W-1:0] fwd_sig_pos;
  logic [  POS_W-1:0] below_lsb_pos;
  logic [  POS_W-1:0] fwd_window;
  logic               fwd_guard;
  logic               fwd_above_lsb;
  logic               fwd_window_ones;
  logic               fwd_round_up;
  logic               fwd_dst_carry;
  logic               fwd_round_kill;

  assign fwd_right       = !fwd_major && (fwd_minor_shift > 0);
  assign fwd_count       = capped_shift(fwd_minor_shift);
  assign fwd_sig_pos     = POS_W'(fwd_kept);
  assign below_lsb_pos   = POS_W'(below_lsb);
  assign fwd_window      = ((POS_ONE << (fwd_count - 1'b1)) - POS_ONE) & ~below_lsb_pos;
  assign fwd_guard       = fwd_sig_pos[fwd_count-1'b1];
  assign fwd_above_lsb   = !below_lsb_pos[fwd_count-1'b1];
  assign fwd_window_ones = ~|(fwd_window & ~POS_W'(fwd_mag));
  assign fwd_round_up    = fwd_round_bit && fwd_above_lsb && fwd_window_ones;
  assign fwd_dst_carry   = fwd_right && (fwd_guard || fwd_round_up);
  assign fwd_round_kill  = fwd_right && fwd_above_lsb;

  // accumulator Dst
  logic [LANE_EXP_W-1:0] ram_exp;
  logic [     MAG_W-1:0] ram_sig;

  always_comb begin
    if (fp16) begin
      ram_exp = LANE_EXP_W'(dst_i[30:26]);
      ram_sig = stochastic ? MAG_W'({1'b1, dst_i[25:16], 13'd0}) : MAG_W'({1'b1, dst_i[25:16]});
    end else if (bf16) begin
      ram_exp = LANE_EXP_W'(dst_i[30:23]);
      ram_sig = stochastic ? MAG_W'({1'b1, dst_i[22:16], 16'd0})
                           : MAG_W'({1'b1, dst_i[22:16], 3'b000});
    end else begin
      ram_exp = LANE_EXP_W'(dst_i[30:23]);
      ram_sig = MAG_W'({1'b1, dst_i[22:0]});
    end
  end

  diff_t               ram_minor_shift;
  logic                ram_major;
  logic  [SHIFT_W-1:0] ram_shift;
  logic  [INDEX_W-1:0] ram_index;
  logic  [SHIFT_W-1:0] ram_count;
  logic  [  POS_W-1:0] ram_sig_pos;
  logic                ram_dst_carry;

  assign ram_minor_shift = diff_t'(prep_i.lane_exp) - diff_t'(ram_exp);
  assign ram_major = (ram_exp > prep_i.lane_exp);
  assign ram_shift = capped_shift(-ram_minor_shift);
  assign ram_index = ram_major ? INDEX_W'(WIN_LOW) : minor_index(
      diff_t'(prep_i.lane_index) - diff_t'(ram_exp)
  );
  assign ram_count = capped_shift(ram_minor_shift);
  assign ram_sig_pos = POS_W'(ram_sig);
  assign ram_dst_carry = !ram_major && (ram_minor_shift > 0) && ram_sig_pos[ram_count-1'b1];

  // Dst source, chosen late so the forward select stays off the critical path
  logic                  src_sign;
  logic [     MAG_W-1:0] src_sig;
  logic                  src_round;
  logic [     MAG_W-1:0] src_round_pos;
  logic [     MAG_W-1:0] src_round_neg;
  logic                  src_power;
  logic                  src_zero;
  logic                  flush;
  logic                  overflow;
  logic                  clamp;
  logic                  major;
  logic [   SHIFT_W-1:0] src_shift;
  logic [   INDEX_W-1:0] win_index;
  logic [LANE_EXP_W-1:0] major_exp;
  logic                  dst_carry;
  logic                  round_kill;

  always_comb begin
    if (dst_fwd_i) begin
      src_sign      = accum_q.sign;
      src_sig       = fwd_kept;
      src_round     = fwd_round_bit;
      src_round_pos = lsb_onehot;
      src_round_neg = ~below_lsb;
      src_power     = fwd_power;
      src_zero      = !fwd_ones[0] || (accum_q.exp == '0);
      flush         = fwd_flush;
      overflow      = !fp16 && fwd_overflow;
      clamp         = fp16 && fwd_clamp;
      major         = fwd_major;
      src_shift     = fwd_shift;
      win_index     = fwd_index;
      major_exp     = fwd_major_exp;
      dst_carry     = fwd_dst_carry;
      round_kill    = fwd_round_kill;
    end else begin
      src_sign      = dst_i[31];
      src_sig       = ram_sig;
      src_round     = 1'b0;
      src_round_pos = '0;
      src_round_neg = '0;
      src_power     = 1'b0;
      src_zero      = (ram_exp == '0);
      flush         = 1'b0;
      overflow      = 1'b0;
      clamp         = 1'b0;
      major         = ram_major;
      src_shift     = ram_shift;
      win_index     = ram_index;
      major_exp     = ram_exp;
      dst_carry     = ram_dst_carry;
      round_kill    = 1'b0;
    end
  end

  // forwarded special values
  logic dst_zero;
  logic special;
  logic dst_major;

  assign dst_zero  = prep_i.ctrl.clear || src_zero || flush;
  assign special   = !dst_zero && (overflow || clamp);
  assign dst_major = !dst_zero && (special ? prep_i.special_major : major);

  // new exponent
  logic [LANE_EXP_W-1:0] new_exp;

  always_comb begin
    if (dst_zero) begin
      new_exp = prep_i.lane_exp;
    end else if (special) begin
      new_exp = prep_i.special_new_exp;
    end else if (major) begin
      new_exp = major_exp;
    end else begin
      new_exp = prep_i.lane_exp;
    end
  end

  // lane terms rounded again at a larger exponent, ties towards +inf. one place more, after a
  // carry, keeps the floor and takes the next bit up as the round bit
  logic [FRAME_W:0] lane0_halves;
  logic [FRAME_W:0] lane1_halves;

  assign lane0_halves = $unsigned($signed({prep_i.lane0, 1'b0}) >>> src_shift);
  assign lane1_halves = $unsigned($signed({prep_i.lane1, 1'b0}) >>> src_shift);

  // one shift normalizes and aligns the previous result. its significand and pending round
  // bit are negated as ones' complements, with the missing ones added as carries
  logic [  WIN_W-1:0] sig_window;
  logic [  WIN_W-1:0] round_window;
  logic [  MAG_W-1:0] sig_placed;
  logic [  MAG_W-1:0] round_placed;
  logic [  MAG_W-1:0] power_placed;
  logic [FRAME_W-1:0] frame_one;

  assign sig_window = {{WIN_HIGH{src_sign}}, src_sig ^ {MAG_W{src_sign}}, {WIN_LOW{src_sign}}};
  assign round_window = {
    {WIN_HIGH{src_sign}}, src_sign ? src_round_neg : src_round_pos, WIN_LOW'(0)
  };
  assign sig_placed = MAG_W'(sig_window >> win_index);
  assign round_placed = MAG_W'(round_window >> win_index);
  assign frame_one = FRAME_W'(1'b1) << frac;
  assign power_placed = frame_one ^ {MAG_W{src_sign}};

  // integer Dst
  logic [ACC_VALUE_W-1:0] int_dst;

  assign int_dst = prep_i.ctrl.clear ? '0 : (dst_fwd_i ? accum_q.value : dst_i);

  // adder terms and carries
  sum_t lanes_term;
  sum_t lane1_term;
  sum_t dst_term;
  sum_t dst_round_term;
  logic lane0_carry;
  logic lane1_carry;
  logic dst_term_carry;

  function automatic sum_t extend_frame(logic [FRAME_W-1:0] value);
    return {{(SUM_W - FRAME_W) {value[FRAME_W-1]}}, value};
  endfunction

  always_comb begin
    lanes_term     = {{(SUM_W - LANE_PART_W) {prep_i.lane_part[LANE_PART_W-1]}}, prep_i.lane_part};
    lane1_term     = '0;
    dst_term       = '0;
    dst_round_term = '0;
    lane0_carry    = 1'b0;
    lane1_carry    = 1'b0;
    dst_term_carry = 1'b0;
    if (is_int) begin
      lanes_term = extend_frame(prep_i.lane0);
      lane1_term = extend_frame(prep_i.lane1);
      dst_term   = {{(SUM_W - ACC_VALUE_W) {int_dst[ACC_VALUE_W-1]}}, int_dst};
    end else begin
      if (dst_major && special) begin
        lanes_term  = extend_frame(prep_i.special_lane0);
        lane1_term  = extend_frame(prep_i.special_lane1);
        lane0_carry = prep_i.special_carry0;
        lane1_carry = prep_i.special_carry1;
      end else if (dst_major && src_power) begin
        lanes_term  = extend_frame({lane0_halves[FRAME_W], lane0_halves[FRAME_W:2]});
        lane1_term  = extend_frame({lane1_halves[FRAME_W], lane1_halves[FRAME_W:2]});
        lane0_carry = lane0_halves[1];
        lane1_carry = lane1_halves[1];
      end else if (dst_major) begin
        lanes_term  = extend_frame(lane0_halves[FRAME_W:1]);
        lane1_term  = extend_frame(lane1_halves[FRAME_W:1]);
        lane0_carry = lane0_halves[0];
        lane1_carry = lane1_halves[0];
      end
      if (special) begin
        dst_term       = {{(SUM_W - MAG_W) {src_sign}}, prep_i.special_mag ^ {MAG_W{src_sign}}};
        dst_term_carry = src_sign;
      end else if (!dst_zero && src_power) begin
        dst_term       = {{(SUM_W - MAG_W) {src_sign}}, power_placed};
        dst_term_carry = src_sign;
      end else if (!dst_zero) begin
        dst_term = {{(SUM_W - MAG_W) {src_sign}}, sig_placed};
        dst_round_term = (round_kill || !src_round) ? '0
                       : {{(SUM_W - MAG_W) {src_sign}}, round_placed};
        dst_term_carry = src_sign ^ dst_carry;
      end
    end
  end

  // parallel prefix adder, in log depth where the generic adder would take twice as many
  // levels
  function automatic sum_t prefix_add(sum_t a, sum_t b, logic carry_in);
    sum_t generate_bits;
    sum_t propagate_bits;
    sum_t group_generate;
    sum_t group_propagate;
    sum_t next_generate;
    sum_t next_propagate;
    generate_bits     = a & b;
    propagate_bits    = a ^ b;
    group_generate    = generate_bits;
    group_generate[0] = generate_bits[0] | (propagate_bits[0] & carry_in);
    group_propagate   = propagate_bits;
    for (int unsigned span = 1; span < SUM_W; span = span * 2) begin
      next_generate  = group_generate;
      next_propagate = group_propagate;
      for (int unsigned i = span; i < SUM_W; i++) begin
        next_generate[i]  = group_generate[i] | (group_propagate[i] & group_generate[i-span]);
        next_propagate[i] = group_propagate[i] & group_propagate[i-span];
      end
      group_generate  = next_generate;
      group_propagate = next_propagate;
    end
    return propagate_bits ^ {group_generate[SUM_W-2:0], carry_in};
  endfunction

  // 4:2 compression and negation
  sum_t             sum1;
  logic [SUM_W-2:0] major1;
  sum_t             carry1;
  sum_t             sum2;
  logic [SUM_W-2:0] major2;
  sum_t             carry2;
  sum_t             total;

  assign sum1 = lanes_term ^ lane1_term ^ dst_term;
  assign major1 = (SUM_W - 1)'((lanes_term & lane1_term) | (lanes_term & dst_term)
                               | (lane1_term & dst_term));
  assign carry1 = {major1, lane0_carry};
  assign sum2 = sum1 ^ carry1 ^ dst_round_term;
  assign major2 = (SUM_W - 1)'((sum1 & carry1) | (sum1 & dst_round_term)
                               | (carry1 & dst_round_term));
  assign carry2 = {major2, lane1_carry};
  assign total = prefix_add(sum2, carry2, dst_term_carry);

  // negative sum magnitude, as ~sum2 + ~carry2 + 2 - dst_term_carry
  logic [MAG_W-1:0] inv_sum2;
  logic [MAG_W-1:0] inv_carry2;
  logic [MAG_W-1:0] neg_const;
  logic [MAG_W-1:0] sum3;
  logic [MAG_W-2:0] major3;
  logic [MAG_W-1:0] total_neg;

  assign inv_sum2 = ~sum2[MAG_W-1:0];
  assign inv_carry2 = ~carry2[MAG_W-1:0];
  assign neg_const = MAG_W'({!dst_term_carry, dst_term_carry});
  assign sum3 = inv_sum2 ^ inv_carry2 ^ neg_const;
  assign major3     = (MAG_W - 1)'((inv_sum2 & inv_carry2) | (inv_sum2 & neg_const)
                    | (inv_carry2 & neg_const));
  assign total_neg = MAG_W'(prefix_add(sum_t'(sum3), sum_t'({major3, 1'b0}), 1'b0));

  // integer saturation
  logic                   int_sat;
  logic [ACC_VALUE_W-1:0] int_value;

  assign int_sat = (total[SUM_W-1:ACC_VALUE_W-1] != '0) && (total[SUM_W-1:ACC_VALUE_W-1] != '1);
  assign int_value = !int_sat ? total[ACC_VALUE_W-1:0]
                   : (total[SUM_W-1] ? {1'b1, {(ACC_VALUE_W - 1){1'b0}}}
                                     : {1'b0, {(ACC_VALUE_W - 1){1'b1}}});

  accum_t accum_d;

  always_comb begin
    accum_d        = '0;
    accum_d.ctrl   = prep_i.ctrl;
    accum_d.random = prep_i.random;
    if (is_int) begin
      accum_d.value = int_value;
      accum_d.sat   = int_sat;
    end else begin
      accum_d.sign  = total[SUM_W-1];
      accum_d.exp   = new_exp;
      accum_d.value = ACC_VALUE_W'(total[SUM_W-1] ? total_neg : total[MAG_W-1:0]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= valid_i;
    end
  end

  // the loop register loads every cycle to keep the enable off the critical path, and its
  // readers qualify it with valid_q
  always_ff @(posedge clk_i) begin
    accum_q <= accum_d;
  end

  assign valid_o = valid_q;
  assign accum_o = accum_q;

`ifndef SYNTHESIS
  // the stochastic round-up of the forwarded result worked out from its leading one
  logic     [TOP_W-1:0] fwd_sig_bits;
  sr_rand_t             fwd_below;
  logic                 fwd_up_model;

  assign fwd_sig_bits = fp32 ? TOP_W'(SIG_BITS_FP32)
                      : (bf16 ? TOP_W'(SIG_BITS_BF16) : TOP_W'(SIG_BITS_FP16));
  assign fwd_below = SR_RAND_W'({fwd_mag, SR_RAND_W'(0)} >> (fwd_top - fwd_sig_bits + 1'b1));
  assign fwd_up_model = (fwd_top >= fwd_sig_bits) && carry_out(fwd_below, accum_q.random);

  // the forwarded Dst as a slot, for the check that it equals the slot stage F writes
  logic  [MAG_W-1:0] fwd_next_power;
  logic  [MAG_W-1:0] fwd_sig;
  logic  [MAG_W-1:0] fwd_round_pos;
  logic  [  MAG_W:0] fwd_rounded;
  logic  [     22:0] fwd_fraction;
  logic  [     31:0] fwd_wide;
  slot_t             fwd_dst_slot;

  assign fwd_next_power = (fwd_ones << 1) & ~fwd_ones;
  assign fwd_sig = fwd_carry ? fwd_next_power : fwd_kept;
  assign fwd_round_pos = (fwd_round_bit && !fwd_carry) ? lsb_onehot : '0;
  assign fwd_rounded = (MAG_W + 1)'(fwd_sig) + (MAG_W + 1)'(fwd_round_pos);
  assign fwd_fraction = 23'(({23'd0, fwd_rounded} << (6'd46 - 6'(fwd_top) - 6'(fwd_carry))) >> 23);

  always_comb begin
    if (!fwd_ones[0] || (accum_q.exp == '0) || fwd_flush) begin
      fwd_wide = '0;
    end else if (!fp16 && fwd_overflow) begin
      fwd_wide = {accum_q.sign, 8'hff, 23'd0};
    end else if (fp16 && fwd_clamp) begin
      fwd_wide = {accum_q.sign, 8'd31, 10'h3ff, 13'd0};
    end else begin
      fwd_wide = {accum_q.sign, fwd_major_exp[7:0], fwd_fraction};
    end
    if (fp16) begin
      fwd_dst_slot = {fwd_wide[31], fwd_wide[27:23], fwd_wide[22:13], 16'd0};
    end else if (bf16) begin
      fwd_dst_slot = {fwd_wide[31:16], 16'd0};
    end else begin
      fwd_dst_slot = fwd_wide;
    end
  end
`endif

  `MXU_ASSERT_KNOWN(accum_valid_known, valid_i)
  `MXU_ASSERT(accum_fwd_after_valid, valid_i && dst_fwd_i |-> valid_q)
  `MXU_ASSERT(accum_fwd_same_fmt,
              valid_i && dst_fwd_i |-> (accum_q.ctrl.acc_fmt == prep_i.ctrl.acc_fmt))
  `MXU_ASSERT(accum_fp_magnitude, valid_i && !is_int |-> (accum_d.value < FP_MAG_LIMIT))
  `MXU_ASSERT(accum_fwd_stochastic_rule,
              valid_i && dst_fwd_i && accum_q.ctrl.stochastic |-> (fwd_round_bit == fwd_up_model))
  `MXU_ASSERT(accum_major_no_carry,
              valid_i && !is_int && !dst_zero && !special && major |-> !dst_carry && !round_kill)

endmodule
