`include "mxu_assert.svh"

module mxu_lane
  import mxu_pkg::*;
  import mxu_math_pkg::*;
(
  input  logic                          clk_i,
  input  logic                          rst_ni,
  input  logic                          valid_i,
  input  math_op_e                      op_i,
  input  opnd_fmt_e                     opnd_fmt_i,
  input  acc_fmt_e                      acc_fmt_i,
  input  logic      [      PHASE_W-1:0] phase_i,
  input  operand_t  [LANE_PRODUCTS-1:0] a_i,
  input  operand_t  [LANE_PRODUCTS-1:0] b_i,
  output logic                          valid_o,
  output lane_sum_t                     sum_o
);

  localparam int unsigned N = LANE_PRODUCTS;
  localparam int unsigned REBIAS_W = 10;
  localparam int unsigned ALIGN_W = 13;
  localparam logic [7:0] ONE_EXP8 = 8'd127;
  localparam logic [7:0] ONE_EXP_FP16 = 8'd15;
  localparam logic [7:0] ONE_INT = 8'd1;

  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [TERM_W-1:0] term_t;
  typedef logic [EXP_SUM_W-1:0] exp_sum_t;

  localparam exp_sum_t KILL_SHIFT = exp_sum_t'(16);

  // mode decode
  logic is_int;
  logic is_elementwise;
  logic is_add;
  logic is_sub;
  logic is_exp8;

  assign is_int         = (opnd_fmt_i == OPND_INT8);
  assign is_exp8        = (opnd_fmt_i == OPND_EXP8);
  assign is_elementwise = (op_i != MOP_MATMUL);
  assign is_add         = (op_i == MOP_ELWADD) || (op_i == MOP_ELWSUB);
  assign is_sub         = (op_i == MOP_ELWSUB);

  // element-wise ops present SrcA * 1 and 1 * SrcB on pairs 0 and 1
  operand_t         one;
  operand_t [N-1:0] pair_a;
  operand_t [N-1:0] pair_b;

  always_comb begin
    one     = '0;
    one.exp = is_int ? ONE_INT : (is_exp8 ? ONE_EXP8 : ONE_EXP_FP16);
    pair_a  = a_i;
    pair_b  = b_i;
    if (is_elementwise) begin
      pair_a    = '0;
      pair_b    = '0;
      pair_a[0] = a_i[0];
      if (is_add) begin
        pair_b[0]      = one;
        pair_a[1]      = one;
        pair_b[1]      = b_i[0];
        pair_b[1].sign = b_i[0].sign ^ is_sub;
      end else begin
        pair_b[0] = b_i[0];
      end
    end
  end

  // 8x8 signed multipliers, of which floating point uses 5x7
  logic     [N-1:0]      pair_zero;
  logic     [N-1:0]      pair_neg;
  logic     [N-1:0][7:0] mul_a;
  logic     [N-1:0][7:0] mul_b;
  product_t [N-1:0]      product;
  product_t [N-1:0]      l1_product_d;
  exp_sum_t [N-1:0]      l1_exp_sum_d;

  for (genvar k = 0; k < N; k++) begin : g_mul
    logic [ 4:0] a_bits;
    logic [ 6:0] b_bits;
    logic [10:0] add_sig;

    assign a_bits       = phase_i[0] ? pair_a[k].man[5:1] : {1'b1, pair_a[k].man[9:6]};
    assign b_bits       = phase_i[1] ? {pair_b[k].man[3:0], 3'b000} : {1'b1, pair_b[k].man[9:4]};

    assign mul_a[k]     = is_int ? pair_a[k].exp : {3'b000, a_bits};
    assign mul_b[k]     = is_int ? pair_b[k].exp : {1'b0, b_bits};
    assign product[k]   = $signed(mul_a[k]) * $signed(mul_b[k]);

    assign pair_zero[k] = (pair_a[k].exp == '0) || (pair_b[k].exp == '0);

    // integer operands carry no sign bit, only the subtract flips pair 1
    if (k == 1) begin : g_sub
      assign pair_neg[k] = is_int ? (is_add && is_sub) : (pair_a[k].sign ^ pair_b[k].sign);
    end else begin : g_sign
      assign pair_neg[k] = !is_int && (pair_a[k].sign ^ pair_b[k].sign);
    end

    // add bypasses the multiplier
    if (k == 0) begin : g_add_a
      assign add_sig = {1'b1, pair_a[k].man};
    end else if (k == 1) begin : g_add_b
      assign add_sig = {1'b1, pair_b[k].man};
    end else begin : g_add_none
      assign add_sig = '0;
    end

    always_comb begin
      if (is_int) begin
        l1_product_d[k] = product[k];
      end else if (pair_zero[k]) begin
        l1_product_d[k] = '0;
      end else if (is_add) begin
        l1_product_d[k] = product_t'(add_sig);
      end else begin
        l1_product_d[k] = product[k];
      end
    end

    assign l1_exp_sum_d[k] = (is_int || pair_zero[k]) ? '0
                           : (EXP_SUM_W'(pair_a[k].exp) + EXP_SUM_W'(pair_b[k].exp));
  end

  // Dst rebias modulo 1024, made of the bias (fp32's for fp16 into fp32) and the phase scaling
  typedef logic [REBIAS_W-1:0] rebias_t;

  localparam rebias_t REBIAS_EXP8 = rebias_t'(1024 - 127);
  localparam rebias_t REBIAS_FP16_TO_FP32 = rebias_t'(127 - 30);
  localparam rebias_t REBIAS_FP16 = rebias_t'(1024 - 15);
  localparam rebias_t PHASE_A_SCALE = rebias_t'(5);
  localparam rebias_t PHASE_B_SCALE = rebias_t'(7);

  rebias_t rebias_base;
  rebias_t phase_scale;
  rebias_t rebias;

  always_comb begin
    if (is_exp8) begin
      rebias_base = REBIAS_EXP8;
    end else if (acc_fmt_i == ACC_FP32) begin
      rebias_base = REBIAS_FP16_TO_FP32;
    end else begin
      rebias_base = REBIAS_FP16;
    end
  end

  assign phase_scale = (phase_i[0] ? PHASE_A_SCALE : '0) + (phase_i[1] ? PHASE_B_SCALE : '0);
  assign rebias      = rebias_base - phase_scale;

  // L1 registers
  logic                    l1_valid_q;
  logic                    l1_is_int_q;
  logic     [REBIAS_W-1:0] l1_rebias_q;
  logic     [       N-1:0] l1_neg_q;
  product_t [       N-1:0] l1_product_q;
  exp_sum_t [       N-1:0] l1_exp_sum_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l1_valid_q <= 1'b0;
    end else begin
      l1_valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      l1_is_int_q  <= is_int;
      l1_rebias_q  <= rebias;
      l1_neg_q     <= pair_neg;
      l1_product_q <= l1_product_d;
      l1_exp_sum_q <= l1_exp_sum_d;
    end
  end

  // L2 max tree and shifts
  exp_sum_t [3:0] max_level1;
  exp_sum_t [1:0] max_level2;
  exp_sum_t       max_exp_sum;

  for (genvar i = 0; i < 4; i++) begin : g_max1
    assign max_level1[i] = (l1_exp_sum_q[2*i+1] > l1_exp_sum_q[2*i])
                         ? l1_exp_sum_q[2*i+1] : l1_exp_sum_q[2*i];
  end

  for (genvar i = 0; i < 2; i++) begin : g_max2
    assign max_level2[i] = (max_level1[2*i+1] > max_level1[2*i])
                         ? max_level1[2*i+1] : max_level1[2*i];
  end

  assign max_exp_sum = (max_level2[1] > max_level2[0]) ? max_level2[1] : max_level2[0];

  // shifts of 16 or more clear the product, coded as 16
  logic [N-1:0][SHIFT_W-1:0] l2_shift_d;

  for (genvar k = 0; k < N; k++) begin : g_shift
    exp_sum_t distance;

    assign distance = max_exp_sum - l1_exp_sum_q[k];

    always_comb begin
      if (l1_is_int_q) begin
        l2_shift_d[k] = '0;
      end else if (distance >= KILL_SHIFT) begin
        l2_shift_d[k] = SHIFT_W'(KILL_SHIFT);
      end else begin
        l2_shift_d[k] = distance[SHIFT_W-1:0];
      end
    end
  end

  logic [REBIAS_W-1:0] lane_exp;
  logic                l2_underflow_d;

  assign lane_exp       = REBIAS_W'(max_exp_sum) + l1_rebias_q;
  assign l2_underflow_d = !l1_is_int_q && ((lane_exp == '0) || lane_exp[REBIAS_W-1]);

  // L2 registers
  logic                                   l2_valid_q;
  logic                                   l2_is_int_q;
  logic                                   l2_underflow_q;
  logic     [LANE_EXP_W-1:0]              l2_exp_q;
  logic     [         N-1:0]              l2_neg_q;
  logic     [         N-1:0][SHIFT_W-1:0] l2_shift_q;
  product_t [         N-1:0]              l2_product_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l2_valid_q <= 1'b0;
    end else begin
      l2_valid_q <= l1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (l1_valid_q) begin
      l2_is_int_q    <= l1_is_int_q;
      l2_underflow_q <= l2_underflow_d;
      l2_exp_q       <= l1_is_int_q ? '0 : lane_exp[LANE_EXP_W-1:0];
      l2_neg_q       <= l1_neg_q;
      l2_shift_q     <= l2_shift_d;
      l2_product_q   <= l1_product_q;
    end
  end

  // L3 alignment and sign
  term_t [N-1:0] l3_term_d;

  for (genvar k = 0; k < N; k++) begin : g_align
    logic  [ALIGN_W-1:0] halves;
    logic  [ALIGN_W-1:0] rounded;
    term_t               magnitude;

    assign halves = {l2_product_q[k][ALIGN_W-2:0], 1'b0} >> l2_shift_q[k];
    assign rounded = (halves + 1'b1) >> 1;
    assign magnitude = l2_is_int_q ? term_t'(l2_product_q[k])
                     : (l2_shift_q[k][SHIFT_W-1] ? term_t'(0) : term_t'(rounded));
    assign l3_term_d[k] = l2_neg_q[k] ? -magnitude : magnitude;
  end

  // L3 registers
  logic                   l3_valid_q;
  logic                   l3_underflow_q;
  logic  [LANE_EXP_W-1:0] l3_exp_q;
  term_t [         N-1:0] l3_term_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l3_valid_q <= 1'b0;
    end else begin
      l3_valid_q <= l2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (l2_valid_q) begin
      l3_underflow_q <= l2_underflow_q;
      l3_exp_q       <= l2_exp_q;
      l3_term_q      <= l3_term_d;
    end
  end

  // L4 sum tree
  term_t [3:0] sum_level1;
  term_t [1:0] sum_level2;
  term_t       lane_sum;

  for (genvar i = 0; i < 4; i++) begin : g_sum1
    assign sum_level1[i] = l3_term_q[2*i] + l3_term_q[2*i+1];
  end

  for (genvar i = 0; i < 2; i++) begin : g_sum2
    assign sum_level2[i] = sum_level1[2*i] + sum_level1[2*i+1];
  end

  assign lane_sum = sum_level2[0] + sum_level2[1];

  logic      out_valid_q;
  lane_sum_t out_sum_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= l3_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (l3_valid_q) begin
      out_sum_q <= l3_underflow_q ? '0 : {l3_exp_q, $unsigned(lane_sum)};
    end
  end

  assign valid_o = out_valid_q;
  assign sum_o   = out_sum_q;

  // legal configurations
`ifndef SYNTHESIS
  logic fmt_pair_legal;
  logic sum_in_range;

  assign fmt_pair_legal = ((opnd_fmt_i == OPND_EXP8) && (acc_fmt_i inside {ACC_FP32, ACC_BF16}))
                       || ((opnd_fmt_i == OPND_FP16) && (acc_fmt_i inside {ACC_FP32, ACC_FP16}))
                       || ((opnd_fmt_i == OPND_INT8) && (acc_fmt_i == ACC_INT32));
  assign sum_in_range = (out_sum_q.sum <= 20'sd131072) && (out_sum_q.sum >= -20'sd130048);
`endif

  `MXU_ASSERT_KNOWN(lane_valid_known, valid_i)
  `MXU_ASSERT(lane_ctrl_known, valid_i |-> !$isunknown({op_i, opnd_fmt_i, acc_fmt_i, phase_i}))
  `MXU_ASSERT(lane_fmt_pair, valid_i |-> fmt_pair_legal)
  `MXU_ASSERT(lane_add_phase0, valid_i && is_add |-> (phase_i == '0))
  `MXU_ASSERT(lane_sum_range, out_valid_q |-> sum_in_range)

endmodule
