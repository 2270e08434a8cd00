`include "mxu_assert.svh"

module mxu_pack_conv
  import mxu_pkg::*;
  import mxu_pack_pkg::*;
(
  input  logic             clk_i,
  input  logic             rst_ni,
  input  logic             en_i,
  input  logic             valid_i,
  input  slot_t            slot_i,
  input  acc_fmt_e         slot_fmt_i,
  input  out_fmt_e         out_fmt_i,
  input  logic             relu_i,
  input  logic      [15:0] multiplier_i,
  input  logic      [ 5:0] shift_i,
  input  sr_state_t        key_i,
  input  logic             stochastic_i,
  input  sr_seed_t         reseed_i,
  output logic      [31:0] result_o,
  output logic             sat_o
);

  localparam int unsigned SIG_W = 24;
  localparam int unsigned KEPT_W = PACK_CONV_KEPT_W;
  localparam int unsigned PRODUCT_W = PACK_CONV_PRODUCT_W;
  localparam int unsigned SUM_W = PACK_CONV_SUM_W;
  localparam int unsigned SHIFT_LIMIT = 25;
  localparam int unsigned RAND_W = SR_RAND_W;

  // largest fp8 values in fp32
  localparam logic [30:0] E4M3_MAX = 31'h43e0_0000;
  localparam logic [30:0] E5M2_MAX = 31'h4760_0000;

  // fp32 exponent fields and rebias
  localparam logic [7:0] FP16_REBIAS = 8'd127 - 8'd15;
  localparam logic [7:0] BF16_MIN_EXPONENT = 8'd1;
  localparam logic [7:0] FP16_MIN_EXPONENT = 8'd127 - 8'd14;
  localparam logic [7:0] E4M3_MIN_EXPONENT = 8'd127 - 8'd6;
  localparam logic [7:0] BIT31_EXPONENT = 8'd127 + 8'd31;

  // output encodings without sign
  localparam logic [18:0] BF16_OVERFLOW = 19'd255 << 7;
  localparam logic [18:0] FP16_OVERFLOW = 19'd31 << 10;
  localparam logic [14:0] BF16_NAN = 15'h7fc0;
  localparam logic [14:0] BF16_INFINITY = 15'h7f80;
  localparam logic [14:0] FP16_NAN = 15'h7e00;
  localparam logic [14:0] FP16_INFINITY = 15'h7c00;
  localparam logic [6:0] E4M3_NAN = 7'h7f;
  localparam logic [6:0] E4M3_LARGEST = 7'h7e;
  localparam logic [6:0] E5M2_NAN = 7'h7e;
  localparam logic [6:0] E5M2_LARGEST = 7'h7b;

  function automatic logic [3:0] man_bits(out_fmt_e fmt);
    case (fmt)
      OUT_BF16:                                    return 4'd7;
      OUT_FP16:                                    return 4'd10;
      OUT_FP8_E4M3:                                return 4'd3;
      OUT_FP8_E5M2, OUT_FP32, OUT_INT8, OUT_INT32: return 4'd2;
      default:                                     return 4'd2;
    endcase
  endfunction

  // smallest normal fp32 exponent
  function automatic logic [7:0] min_normal(out_fmt_e fmt);
    case (fmt)
      OUT_BF16:                                              return BF16_MIN_EXPONENT;
      OUT_FP8_E4M3:                                          return E4M3_MIN_EXPONENT;
      OUT_FP16, OUT_FP8_E5M2, OUT_FP32, OUT_INT8, OUT_INT32: return FP16_MIN_EXPONENT;
      default:                                               return FP16_MIN_EXPONENT;
    endcase
  endfunction

  function automatic logic [5:0] leading_zeros(logic [31:0] value);
    logic [5:0] count;
    count = 6'd32;
    for (int unsigned i = 0; i < 32; i++) begin
      if (value[i]) begin
        count = 6'(31 - i);
      end
    end
    return count;
  endfunction

  // random numbers, one step per beat of a stochastic command
  sr_seed_t reseed;
  sr_rand_t rand_value;

  assign reseed = '{load: en_i && reseed_i.load, seed: reseed_i.seed};

  mxu_sr_gen u_sr_gen (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .key_i   (key_i),
    .reseed_i(reseed),
    .step_i  (en_i && stochastic_i),
    .rand_o  (rand_value)
  );

  // stage 1 alignment and product
  slot_t                    x;
  logic              [31:0] widened;
  logic              [31:0] high_half;
  logic              [31:0] f;
  pack_conv_kind_e          kind;
  pack_conv_stage1_t        s1_d;
  pack_conv_stage1_t        s1_q;
  logic                     s1_valid_q;

  always_comb begin
    logic [      7:0] exp_eff;
    logic [      7:0] under;
    logic [      7:0] distance;
    logic [      7:0] shift;
    logic [SIG_W-1:0] sig;
    logic [     31:0] magnitude;

    exp_eff   = '0;
    under     = '0;
    distance  = '0;
    shift     = '0;
    sig       = '0;
    magnitude = '0;
    x         = (relu_i && slot_i[31]) ? '0 : slot_i;
    widened   = (x[30:26] == '0) ? '0 : {x[31], 8'(x[30:26]) + FP16_REBIAS, x[25:16], 13'd0};
    high_half = {x[31:16], 16'd0};
    f         = (slot_fmt_i == ACC_FP16) ? widened : (slot_fmt_i == ACC_BF16) ? high_half : x;

    case (out_fmt_i)
      OUT_FP32:                   kind = (slot_fmt_i == ACC_INT32) ? PACK_ITOF : PACK_COPY;
      OUT_BF16:                   kind = (slot_fmt_i == ACC_BF16) ? PACK_COPY : PACK_NARROW;
      OUT_FP16:                   kind = (slot_fmt_i == ACC_FP16) ? PACK_COPY : PACK_NARROW;
      OUT_FP8_E4M3, OUT_FP8_E5M2: kind = PACK_NARROW;
      OUT_INT32:                  kind = PACK_COPY;
      OUT_INT8:                   kind = PACK_INT8;
      default:                    kind = PACK_NARROW;
    endcase

    s1_d            = '0;
    s1_d.kind       = kind;
    s1_d.out_fmt    = out_fmt_i;
    s1_d.stochastic = stochastic_i;
    s1_d.shift      = shift_i;

    case (kind)
      PACK_COPY: begin
        if (out_fmt_i inside {OUT_BF16, OUT_FP16}) begin
          s1_d.data.copy.bits = {16'd0, x[31:16]};
        end else begin
          s1_d.data.copy.bits = f;
        end
      end

      PACK_NARROW: begin
        s1_d.sign     = f[31];
        s1_d.nan      = (f[30:23] == 8'hff) && (f[22:0] != '0);
        s1_d.infinite = (f[30:23] == 8'hff) && (f[22:0] == '0);
        if (out_fmt_i == OUT_FP8_E4M3) begin
          s1_d.sat = !s1_d.nan && (f[30:0] > E4M3_MAX);
        end else if (out_fmt_i == OUT_FP8_E5M2) begin
          s1_d.sat = !s1_d.nan && (f[30:0] > E5M2_MAX);
        end

        // align to the output lsb
        exp_eff  = (f[30:23] == '0) ? 8'd1 : f[30:23];
        sig      = {f[30:23] != '0, f[22:0]};
        under    = (exp_eff < min_normal(out_fmt_i)) ? min_normal(out_fmt_i) - exp_eff : '0;
        distance = 8'd23 - 8'(man_bits(out_fmt_i)) + under;
        shift    = distance;
        if (shift > 8'(SHIFT_LIMIT)) begin
          shift = 8'(SHIFT_LIMIT);
        end
        s1_d.data.narrow.kept = KEPT_W'(sig >> shift);
        s1_d.data.narrow.guard = (shift > 8'(SIG_W)) ? 1'b0 : sig[5'(shift-8'd1)];
        s1_d.data.narrow.sticky = (sig & ~({SIG_W{1'b1}} << (shift - 8'd1))) != '0;
        s1_d.data.narrow.base = (exp_eff < min_normal(out_fmt_i)) ? '0 :
            exp_eff - min_normal(out_fmt_i);

        // the 16 bits below the output lsb
        s1_d.data.narrow.fraction = RAND_W'({sig, RAND_W'(0)} >> distance);
      end

      PACK_ITOF: begin
        magnitude                = x[31] ? (~x + 32'd1) : x;
        s1_d.sign                = x[31];
        s1_d.data.itof.magnitude = magnitude;
        s1_d.data.itof.zeros     = leading_zeros(magnitude);
      end

      PACK_INT8: begin
        s1_d.data.int8_product = unsigned'(PRODUCT_W'(signed'(x)) * PRODUCT_W'(signed'(multiplier_i)));
      end
      default: begin
        s1_d.data = '0;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else if (en_i) begin
      s1_valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      s1_q <= s1_d;
    end
  end

  // stage 2 rounding and packing
  pack_conv_stage2_t s2_d;
  pack_conv_stage2_t s2_q;
  logic              s2_valid_q;

  always_comb begin
    logic [ RAND_W:0] narrow_chance;
    logic [ RAND_W:0] itof_chance;
    logic             narrow_up;
    logic             itof_up;
    logic [ KEPT_W:0] rounded;
    logic [     18:0] magnitude;
    logic [     18:0] overflow;
    logic [      3:0] mbits;
    logic [     31:0] norm;
    logic [  SIG_W:0] sig;
    logic [      7:0] exp;
    logic [SUM_W-1:0] offset;
    logic [     15:0] half;
    logic [      7:0] byte_out;

    s2_d          = '0;
    s2_d.shift    = s1_q.shift;
    half          = '0;
    byte_out      = '0;
    norm          = '0;
    itof_chance   = '0;
    itof_up       = 1'b0;
    sig           = '0;
    exp           = '0;
    offset        = '0;

    // stochastic rounding increments when the fraction and R carry into the lsb
    narrow_chance = {1'b0, s1_q.data.narrow.fraction} + {1'b0, rand_value};
    if (s1_q.stochastic) begin
      narrow_up = narrow_chance[RAND_W];
    end else begin
      narrow_up = s1_q.data.narrow.guard && (s1_q.data.narrow.sticky || s1_q.data.narrow.kept[0]);
    end

    mbits     = man_bits(s1_q.out_fmt);
    rounded   = {1'b0, s1_q.data.narrow.kept} + (KEPT_W + 1)'(narrow_up);
    magnitude = (19'(s1_q.data.narrow.base) << mbits) + 19'(rounded);
    overflow  = (s1_q.out_fmt == OUT_BF16) ? BF16_OVERFLOW : FP16_OVERFLOW;

    case (s1_q.kind)
      PACK_COPY: begin
        s2_d.value = SUM_W'(s1_q.data.copy.bits);
      end

      PACK_NARROW: begin
        half     = {s1_q.sign, magnitude[14:0]};
        byte_out = {s1_q.sign, magnitude[6:0]};
        case (s1_q.out_fmt)
          OUT_BF16: begin
            if (s1_q.nan) begin
              half = {s1_q.sign, BF16_NAN};
            end else if (s1_q.infinite || magnitude >= overflow) begin
              half = {s1_q.sign, BF16_INFINITY};
            end
            s2_d.value = SUM_W'(half);
          end
          OUT_FP16: begin
            if (s1_q.nan) begin
              half = {s1_q.sign, FP16_NAN};
            end else if (s1_q.infinite || magnitude >= overflow) begin
              half = {s1_q.sign, FP16_INFINITY};
            end
            s2_d.value = SUM_W'(half);
          end
          OUT_FP8_E4M3: begin
            if (s1_q.nan) begin
              byte_out = {s1_q.sign, E4M3_NAN};
            end else if (s1_q.sat) begin
              byte_out = {s1_q.sign, E4M3_LARGEST};
            end
            s2_d.value = SUM_W'(byte_out);
            s2_d.sat   = s1_q.sat;
          end
          OUT_FP8_E5M2: begin
            if (s1_q.nan) begin
              byte_out = {s1_q.sign, E5M2_NAN};
            end else if (s1_q.sat) begin
              byte_out = {s1_q.sign, E5M2_LARGEST};
            end
            s2_d.value = SUM_W'(byte_out);
            s2_d.sat   = s1_q.sat;
          end
          OUT_FP32, OUT_INT8, OUT_INT32: begin
            s2_d.value = '0;
          end
          default: begin
            s2_d.value = '0;
          end
        endcase
      end

      PACK_ITOF: begin
        norm        = s1_q.data.itof.magnitude << s1_q.data.itof.zeros;
        itof_chance = {1'b0, norm[7:0], 8'd0} + {1'b0, rand_value};
        if (s1_q.stochastic) begin
          itof_up = itof_chance[RAND_W];
        end else begin
          itof_up = norm[7] && (norm[6:0] != '0 || norm[8]);
        end
        sig = {1'b0, norm[31:8]} + (SIG_W + 1)'(itof_up);
        exp = BIT31_EXPONENT - 8'(s1_q.data.itof.zeros) + 8'(sig[SIG_W]);
        if (s1_q.data.itof.magnitude == '0) begin
          s2_d.value = '0;
        end else begin
          s2_d.value = SUM_W'({s1_q.sign, exp, sig[SIG_W] ? 23'd0 : sig[22:0]});
        end
      end

      PACK_INT8: begin
        // past 47 the rounded product shifts out to zero
        s2_d.int8  = 1'b1;
        s2_d.zero  = (s1_q.shift >= 6'(PRODUCT_W));
        offset     = (s1_q.shift == '0) ? '0 : SUM_W'(1) << (s1_q.shift - 6'd1);
        s2_d.value = {s1_q.data.int8_product[PRODUCT_W-1], s1_q.data.int8_product} + offset;
      end
      default: begin
        s2_d.value = '0;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else if (en_i) begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      s2_q <= s2_d;
    end
  end

  // int8 shift and saturation
  always_comb begin
    logic signed [SUM_W-1:0] scaled;
    scaled   = $signed(s2_q.value) >>> s2_q.shift;
    result_o = s2_q.value[31:0];
    sat_o    = s2_valid_q && s2_q.sat;
    if (s2_q.int8) begin
      if (s2_q.zero) begin
        result_o = '0;
      end else if (scaled > SUM_W'(signed'(127))) begin
        result_o = 32'h7f;
        sat_o    = s2_valid_q;
      end else if (scaled < -SUM_W'(signed'(128))) begin
        result_o = 32'h80;
        sat_o    = s2_valid_q;
      end else begin
        result_o = 32'(scaled[7:0]);
      end
    end
  end

  `MXU_ASSERT_KNOWN(pack_conv_en_known, en_i)
  `MXU_ASSERT(
      pack_conv_legal_pair,
      valid_i |-> !(slot_fmt_i == ACC_INT32 && out_fmt_i inside {OUT_BF16, OUT_FP16, OUT_FP8_E4M3, OUT_FP8_E5M2}))
  `MXU_ASSERT(pack_conv_int_out_from_int,
              valid_i && out_fmt_i inside {OUT_INT8, OUT_INT32} |-> slot_fmt_i == ACC_INT32)
  `MXU_ASSERT(pack_conv_hold, !en_i |=> $stable(s2_valid_q) && $stable(s1_valid_q))
  `MXU_ASSERT(pack_conv_rand_hold, !en_i |=> $stable(rand_value))
  `MXU_ASSERT_KNOWN(pack_conv_rand_known, {stochastic_i, reseed_i.load})

endmodule
