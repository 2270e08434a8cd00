`include "mxu_assert.svh"

module mxu_unpack_conv
  import mxu_pkg::*;
  import mxu_unpack_pkg::*;
#(
  localparam int unsigned ROW_BYTES = 4 * COLS
) (
  input  logic                          clk_i,
  input  logic                          rst_ni,
  input  logic                          load_i,
  input  in_fmt_e                       fmt_i,
  input  logic        [8*ROW_BYTES-1:0] raw_i,
  input  logic        [            7:0] scale_i,
  output operand_t    [       COLS-1:0] row_o,
  output unpack_evt_t                   evt_o
);

  localparam logic [7:0] EXP_MAX = 8'hff;
  localparam logic [9:0] MAN_NAN = 10'h3ff;
  localparam int unsigned FP32_ROUND_LSB = 13;

  function automatic unpack_conv_t convert_bf16(logic [15:0] x);
    unpack_conv_t result;
    result = '0;
    if (x[14:7] != '0) begin
      result.operand = '{sign: x[15], man: {x[6:0], 3'b000}, exp: x[14:7]};
    end
    result.evt.nan_inf = (x[14:7] == EXP_MAX);
    return result;
  endfunction

  function automatic unpack_conv_t convert_fp16(logic [15:0] x);
    unpack_conv_t result;
    result = '0;
    if (x[14:10] != '0) begin
      result.operand = '{sign: x[15], man: x[9:0], exp: {3'b000, x[14:10]}};
    end
    result.evt.nan_inf = (x[14:10] == 5'h1f);
    return result;
  endfunction

  // tf32 rounding, where exponent 255 keeps its truncated mantissa and never carries
  function automatic unpack_conv_t convert_fp32(logic [31:0] x);
    unpack_conv_t        result;
    logic         [ 7:0] exp;
    logic         [ 9:0] kept;
    logic                guard;
    logic                sticky;
    logic                round_up;
    logic         [10:0] rounded;
    result   = '0;
    exp      = x[30:23];
    kept     = x[22:FP32_ROUND_LSB];
    guard    = x[FP32_ROUND_LSB-1];
    sticky   = |x[FP32_ROUND_LSB-2:0];
    round_up = guard && (sticky || kept[0]) && (exp != EXP_MAX);
    rounded  = {1'b0, kept} + {10'd0, round_up};
    if (exp != '0) begin
      result.operand.sign = x[31];
      result.operand.man  = rounded[9:0];
      result.operand.exp  = exp + {7'd0, rounded[10]};
    end
    result.evt.nan_inf = (exp == EXP_MAX);
    return result;
  endfunction

  // fp8 with an e8m0 scale
  function automatic unpack_conv_t convert_fp8(logic [7:0] x, logic e5m2, logic [7:0] scale);
    unpack_conv_t       result;
    logic               sign;
    logic         [4:0] exp;
    logic         [2:0] man;
    logic         [4:0] bias;
    logic               special;
    logic               infinite;
    logic signed  [9:0] unbiased;
    logic signed  [9:0] scaled;
    logic         [9:0] frac;
    result = '0;
    sign   = x[7];
    if (e5m2) begin
      exp      = x[6:2];
      man      = {x[1:0], 1'b0};
      bias     = 5'd15;
      special  = (exp == 5'h1f);
      infinite = special && (x[1:0] == 2'b00);
    end else begin
      exp      = {1'b0, x[6:3]};
      man      = x[2:0];
      bias     = 5'd7;
      special  = (x[6:0] == 7'h7f);
      infinite = 1'b0;
    end

    // man is left-aligned in three bits for both formats
    frac     = {man, 7'd0};
    unbiased = signed'({5'd0, exp}) - signed'({5'd0, bias});
    if (exp == '0) begin
      if (man[2]) begin
        frac     = {man[1:0], 8'd0};
        unbiased = 10'sd0 - signed'({5'd0, bias});
      end else if (man[1]) begin
        frac     = {man[0], 9'd0};
        unbiased = -10'sd1 - signed'({5'd0, bias});
      end else begin
        frac     = '0;
        unbiased = -10'sd2 - signed'({5'd0, bias});
      end
    end
    scaled = unbiased + signed'({2'b00, scale});

    // a nan scale makes every element nan, an e5m2 infinity included
    if (scale == EXP_MAX || special) begin
      result.operand = '{
          sign: sign,
          man: (infinite && scale != EXP_MAX) ? '0 : MAN_NAN,
          exp: EXP_MAX
      };
      result.evt.nan_inf = 1'b1;
    end else if (exp == '0 && man == '0) begin
      result.operand = '0;
    end else if (scaled > 10'sd255) begin
      result.operand       = '{sign: sign, man: MAN_NAN, exp: EXP_MAX};
      result.evt.scale_sat = 1'b1;
    end else if (scaled < 10'sd1) begin
      result.operand       = '0;
      result.evt.fp8_flush = 1'b1;
    end else begin
      result.operand = '{sign: sign, man: frac, exp: scaled[7:0]};
    end
    return result;
  endfunction

  unpack_conv_t [COLS-1:0] converted;
  operand_t     [COLS-1:0] row_q;
  unpack_evt_t             evt_d;
  unpack_evt_t             evt_q;

  always_comb begin
    evt_d = '0;
    for (int unsigned c = 0; c < COLS; c++) begin
      case (fmt_i)
        IN_BF16:     converted[c] = convert_bf16(raw_i[16*c+:16]);
        IN_FP16:     converted[c] = convert_fp16(raw_i[16*c+:16]);
        IN_FP32:     converted[c] = convert_fp32(raw_i[32*c+:32]);
        IN_FP8_E4M3: converted[c] = convert_fp8(raw_i[8*c+:8], 1'b0, scale_i);
        IN_FP8_E5M2: converted[c] = convert_fp8(raw_i[8*c+:8], 1'b1, scale_i);
        IN_INT8:     converted[c] = '{operand: operand_t'({11'd0, raw_i[8*c+:8]}), evt: '0};
        default:     converted[c] = '0;
      endcase
      evt_d = evt_d | converted[c].evt;
    end
  end

  // operand row
  always_ff @(posedge clk_i) begin
    if (load_i) begin
      for (int unsigned c = 0; c < COLS; c++) begin
        row_q[c] <= converted[c].operand;
      end
    end
  end

  // status pulse
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_q <= '0;
    end else begin
      evt_q <= load_i ? evt_d : '0;
    end
  end

  assign row_o = row_q;
  assign evt_o = evt_q;

  `MXU_ASSERT_KNOWN(unpack_conv_load_known, load_i)
  `MXU_ASSERT(
      unpack_conv_fmt_legal,
      load_i |-> (fmt_i inside {IN_BF16, IN_FP16, IN_FP32, IN_FP8_E4M3, IN_FP8_E5M2, IN_INT8}))

`ifndef SYNTHESIS
  // events against the operands of the row that raised them
  localparam logic [7:0] FP16_EXP_MAX = 8'h1f;

  logic    loaded_q;
  in_fmt_e loaded_fmt_q;
  logic    row_special;
  logic    row_zero;
  logic    evt_in_row;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loaded_q <= 1'b0;
    end else begin
      loaded_q <= load_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_i) begin
      loaded_fmt_q <= fmt_i;
    end
  end

  always_comb begin
    row_special = 1'b0;
    row_zero    = 1'b0;
    for (int unsigned c = 0; c < COLS; c++) begin
      row_special |= row_o[c].exp == ((loaded_fmt_q == IN_FP16) ? FP16_EXP_MAX : EXP_MAX);
      row_zero |= row_o[c] == '0;
    end
  end

  assign evt_in_row = loaded_q && (loaded_fmt_q != IN_INT8)
                   && (!(evt_o.nan_inf || evt_o.scale_sat) || row_special)
                   && (!evt_o.fp8_flush || (row_zero
                   && (loaded_fmt_q inside {IN_FP8_E4M3, IN_FP8_E5M2})));

  `MXU_ASSERT(unpack_conv_evt_in_row, (evt_o != '0) |-> evt_in_row)
`endif

endmodule
