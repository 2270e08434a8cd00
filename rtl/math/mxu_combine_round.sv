`include "mxu_assert.svh"

module mxu_combine_round
  import mxu_pkg::*;
  import mxu_math_pkg::*;
(
  input  logic   clk_i,
  input  logic   rst_ni,
  input  logic   valid_i,
  input  accum_t accum_i,
  output logic   valid_o,
  output slot_t  result_o,
  output logic   overflow_o,
  output logic   flush_o
);

  localparam int unsigned NORM_W = 29;
  localparam int unsigned ROUNDED_W = SIG_BITS_FP32 + 1;

  typedef logic signed [EXP_DIFF_W-1:0] diff_t;

  logic             fp32;
  logic             bf16;
  logic             fp16;
  logic             is_int;
  logic [TOP_W-1:0] frac;

  assign fp32   = (accum_i.ctrl.acc_fmt == ACC_FP32);
  assign bf16   = (accum_i.ctrl.acc_fmt == ACC_BF16);
  assign fp16   = (accum_i.ctrl.acc_fmt == ACC_FP16);
  assign is_int = (accum_i.ctrl.acc_fmt == ACC_INT32);
  assign frac   = frame_frac(accum_i.ctrl.acc_fmt, accum_i.ctrl.stochastic);

  // normalize to bit 28
  logic [ MAG_W-1:0] magnitude;
  logic [ TOP_W-1:0] top;
  logic [NORM_W-1:0] normalized;
  logic              is_zero;

  assign magnitude  = accum_i.value[MAG_W-1:0];
  assign top        = lead_one(magnitude);
  assign normalized = NORM_W'(magnitude << (TOP_W'(NORM_W - 1) - top));
  assign is_zero    = (accum_i.exp == '0) || (magnitude == '0);

  // round, ties away from zero or stochastically on the bits below the kept ones
  logic     [ROUNDED_W-1:0] kept;
  logic                     round_bit;
  sr_rand_t                 below;
  logic                     increment;
  logic     [ROUNDED_W-1:0] rounded;
  logic                     carry;
  logic     [         22:0] fraction;

  always_comb begin
    if (fp32) begin
      kept      = ROUNDED_W'(normalized[NORM_W-1:NORM_W-SIG_BITS_FP32]);
      round_bit = normalized[NORM_W-SIG_BITS_FP32-1];
      below     = '0;
    end else if (bf16) begin
      kept      = ROUNDED_W'(normalized[NORM_W-1:NORM_W-SIG_BITS_BF16]);
      round_bit = normalized[NORM_W-SIG_BITS_BF16-1];
      below     = normalized[NORM_W-SIG_BITS_BF16-1-:SR_RAND_W];
    end else begin
      kept      = ROUNDED_W'(normalized[NORM_W-1:NORM_W-SIG_BITS_FP16]);
      round_bit = normalized[NORM_W-SIG_BITS_FP16-1];
      below     = normalized[NORM_W-SIG_BITS_FP16-1-:SR_RAND_W];
    end
  end

  assign increment = accum_i.ctrl.stochastic ? carry_out(below, accum_i.random) : round_bit;
  assign rounded   = kept + ROUNDED_W'(increment);

  always_comb begin
    if (fp32) begin
      carry    = rounded[SIG_BITS_FP32];
      fraction = rounded[SIG_BITS_FP32-2:0];
    end else if (bf16) begin
      carry    = rounded[SIG_BITS_BF16];
      fraction = {rounded[SIG_BITS_BF16-2:0], 16'd0};
    end else begin
      carry    = rounded[SIG_BITS_FP16];
      fraction = {rounded[SIG_BITS_FP16-2:0], 13'd0};
    end
  end

  // result exponent and specials
  diff_t result_exp;
  logic  flush;
  logic  overflow;
  logic  clamp;

  assign result_exp = diff_t'(accum_i.exp) + diff_t'(top) - diff_t'(frac) + diff_t'(carry);
  assign flush      = !is_zero && (result_exp <= 0);
  assign overflow   = !is_zero && !fp16 && (result_exp >= diff_t'(255));
  assign clamp      = !is_zero && fp16 && (result_exp >= diff_t'(32));

  // fp32 layout and narrowing
  logic  [31:0] wide;
  slot_t        slot_d;

  always_comb begin
    if (is_zero || flush) begin
      wide = '0;
    end else if (overflow) begin
      wide = {accum_i.sign, 8'hff, 23'd0};
    end else if (clamp) begin
      wide = {accum_i.sign, 8'd31, 10'h3ff, 13'd0};
    end else begin
      // a carry leaves a zero fraction, the power of two above
      wide = {accum_i.sign, result_exp[7:0], carry ? 23'd0 : fraction};
    end
  end

  always_comb begin
    if (is_int) begin
      slot_d = accum_i.value;
    end else if (fp16) begin
      slot_d = {wide[31], wide[27:23], wide[22:13], 16'd0};
    end else if (bf16) begin
      slot_d = {wide[31:16], 16'd0};
    end else begin
      slot_d = wide;
    end
  end

  logic  valid_q;
  slot_t result_q;
  logic  overflow_q;
  logic  flush_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      result_q   <= slot_d;
      overflow_q <= is_int ? accum_i.sat : (overflow || clamp);
      flush_q    <= !is_int && flush;
    end
  end

  assign valid_o    = valid_q;
  assign result_o   = result_q;
  assign overflow_o = overflow_q;
  assign flush_o    = flush_q;

  `MXU_ASSERT_KNOWN(round_valid_known, valid_i)
  `MXU_ASSERT(round_normalized, valid_i && !is_int && !is_zero |-> normalized[NORM_W-1])

endmodule
