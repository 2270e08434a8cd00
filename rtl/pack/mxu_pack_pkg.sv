package mxu_pack_pkg;

  import mxu_pkg::*;

  localparam int unsigned PACK_COUNT_W = 6;
  localparam int unsigned PACK_BEAT_ROWS = 4;
  localparam int unsigned PACK_LANES = PACK_BEAT_ROWS * COLS;
  localparam int unsigned PACK_RING = 4;
  localparam int unsigned PACK_RING_IDX_W = $clog2(PACK_RING);

  // pipeline enable copies
  localparam int unsigned PACK_EN_LANE_GROUP = 8;
  localparam int unsigned PACK_EN_LANE_COPIES = PACK_LANES / PACK_EN_LANE_GROUP;

  typedef struct packed {
    logic stage;
    logic beats;
  } pack_ctrl_en_t;

  typedef struct packed {
    pack_ctrl_en_t                  ctrl;
    logic                           ring;
    logic [PACK_EN_LANE_COPIES-1:0] lanes;
  } pack_en_t;

  // conversion lane
  localparam int unsigned PACK_CONV_KEPT_W = 11;
  localparam int unsigned PACK_CONV_PRODUCT_W = 48;
  localparam int unsigned PACK_CONV_SUM_W = PACK_CONV_PRODUCT_W + 1;

  typedef struct packed {
    logic                    half;
    acc_fmt_e                slot_fmt;
    out_fmt_e                out_fmt;
    logic                    relu;
    logic [ACC_BLOCK_W-1:0]  acc_base;
    logic [ACC_BLOCK_W-1:0]  m_stride;
    logic [ACC_BLOCK_W-1:0]  n_stride;
    logic [PACK_COUNT_W-1:0] m_last;
    logic [PACK_COUNT_W-1:0] n_last;
    gaddr_t                  spad;
    gaddr_t                  row_stride;
    gaddr_t                  row_stride3;
    gaddr_t                  scale;
    logic [1:0]              out_log;
    logic                    stochastic;
    logic                    reseed;
    sr_state_t               seed;
  } pack_job_t;

  typedef struct packed {
    logic [15:0] multiplier;
    logic [5:0]  shift;
  } pack_scale_t;

  // scratchpad write beat
  typedef struct packed {
    logic                       we;
    logic                       last;
    gaddr_t [PACK_GRANULES-1:0] addr;
  } pack_beat_t;

  // beat as the write queue takes it
  typedef struct packed {
    out_fmt_e                 out_fmt;
    logic [PACK_GRANULES-1:0] mask;
    pack_beat_t               beat;
  } pack_write_t;

  // first stage beat, with the rounding controls of the lanes
  typedef struct packed {
    logic        stochastic;
    sr_seed_t    reseed;
    pack_write_t write;
  } pack_stage_t;

  // lane select
  typedef struct packed {
    logic [PACK_RING_IDX_W-1:0] read;
    logic                       pair;
    logic [2:0]                 beat;
  } pack_ring_sel_t;

  typedef enum logic [1:0] {
    PACK_COPY,
    PACK_NARROW,
    PACK_ITOF,
    PACK_INT8
  } pack_conv_kind_e;

  typedef struct packed {
    logic [15:0] unused;
    logic [31:0] bits;
  } pack_conv_copy_t;

  typedef struct packed {
    logic [10:0]                 unused;
    sr_rand_t                    fraction;
    logic [7:0]                  base;
    logic                        sticky;
    logic                        guard;
    logic [PACK_CONV_KEPT_W-1:0] kept;
  } pack_conv_narrow_t;

  typedef struct packed {
    logic [9:0]  unused;
    logic [5:0]  zeros;
    logic [31:0] magnitude;
  } pack_conv_itof_t;

  typedef union packed {
    pack_conv_copy_t                copy;
    pack_conv_narrow_t              narrow;
    pack_conv_itof_t                itof;
    logic [PACK_CONV_PRODUCT_W-1:0] int8_product;
  } pack_conv_work_t;

  typedef struct packed {
    pack_conv_kind_e kind;
    out_fmt_e        out_fmt;
    logic            stochastic;
    logic            sign;
    logic            nan;
    logic infinite;
    logic            sat;
    logic [5:0]      shift;
    pack_conv_work_t data;
  } pack_conv_stage1_t;

  typedef struct packed {
    logic                       int8;
    logic                       zero;
    logic                       sat;
    logic [5:0]                 shift;
    logic [PACK_CONV_SUM_W-1:0] value;
  } pack_conv_stage2_t;

endpackage
