package mxu_unpack_pkg;

  import mxu_pkg::*;

  // job row offsets
  localparam int unsigned UNPACK_MAX_RATE = 3;
  localparam int unsigned UNPACK_OFFSETS = (1 << UNPACK_MAX_RATE) + 1;
  localparam int unsigned UNPACK_OFFSET_W = SPAD_ADDR_W + 1;
  localparam int unsigned UNPACK_FP32_GRANULES = 4;
  localparam int unsigned UNPACK_FP8_MAX_ROWS = 4;

  // offsets are kept one bit wider than a byte address because fp8 scale positions count
  // half bytes of the scale array
  typedef logic [UNPACK_OFFSET_W-1:0] unpack_offset_t;

  typedef struct packed {
    in_fmt_e                             fmt;
    logic                                transpose;
    logic                                release_step;
    gaddr_t                              base;
    gaddr_t                              slot_stride;
    gaddr_t                              step_stride;
    unpack_offset_t                      scale_position;
    logic [3:0]                          count;
    logic [2:0]                          first_slot;
    logic [15:0]                         k_steps;
    unpack_offset_t [UNPACK_OFFSETS-1:0] row_offset;
  } unpack_job_t;

  // converted operand and status
  typedef struct packed {
    operand_t    operand;
    unpack_evt_t evt;
  } unpack_conv_t;

  // widest beat slots
  function automatic int unsigned unpack_slots(int unsigned wr_rows);
    return (UNPACK_FP32_GRANULES * wr_rows < UNPACK_GRANULES) ? UNPACK_FP32_GRANULES * wr_rows
                                                              : UNPACK_GRANULES;
  endfunction

  function automatic int unsigned unpack_fp8_rows(int unsigned wr_rows);
    return (wr_rows < UNPACK_FP8_MAX_ROWS) ? wr_rows : UNPACK_FP8_MAX_ROWS;
  endfunction

  // beat rate cap
  function automatic int unsigned unpack_rate_cap(int unsigned tile_rows, int unsigned wr_rows);
    int unsigned tile_rows_log;
    int unsigned wr_rows_log;
    tile_rows_log = unsigned'($clog2(tile_rows));
    wr_rows_log   = unsigned'($clog2(wr_rows));
    return (tile_rows_log < wr_rows_log) ? tile_rows_log : wr_rows_log;
  endfunction

  function automatic logic [1:0] granule_log(in_fmt_e fmt);
    case (fmt)
      IN_BF16, IN_FP16:                  return 2'd1;
      IN_FP32:                           return 2'd2;
      IN_FP8_E4M3, IN_FP8_E5M2, IN_INT8: return 2'd0;
      default:                           return 2'd0;
    endcase
  endfunction

  function automatic logic is_fp8(in_fmt_e fmt);
    return (fmt == IN_FP8_E4M3) || (fmt == IN_FP8_E5M2);
  endfunction

endpackage
