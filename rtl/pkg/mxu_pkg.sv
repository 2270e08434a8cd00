package mxu_pkg;

  // array geometry
  localparam int unsigned COLS = 16;
  localparam int unsigned KDIM = 16;
  localparam int unsigned LANE_PRODUCTS = 8;
  localparam int unsigned A_TILES = 4;
  localparam int unsigned B_BLOCKS = 8;
  localparam int unsigned A_TILE_W = $clog2(A_TILES);
  localparam int unsigned A_ROW_W = $clog2(KDIM);
  localparam int unsigned B_BLOCK_W = $clog2(B_BLOCKS);
  localparam int unsigned SRC_BANKS = 2;
  localparam int unsigned ACC_HALVES = 2;
  localparam int unsigned ACC_BLOCKS = 32;
  localparam int unsigned ACC_BLOCK_W = $clog2(ACC_BLOCKS);

  // operand and slot
  localparam int unsigned SLOT_W = 32;

  typedef struct packed {
    logic       sign;
    logic [9:0] man;
    logic [7:0] exp;
  } operand_t;

  typedef logic [SLOT_W-1:0] slot_t;

  // lane to combiner sum
  localparam int unsigned LANE_SUM_W = 20;

  typedef struct packed {
    logic [8:0]                   exp;
    logic signed [LANE_SUM_W-1:0] sum;
  } lane_sum_t;

  // scratchpad geometry
  localparam int unsigned SPAD_ADDR_W = 19;
  localparam int unsigned SPAD_BANKS = 32;
  localparam int unsigned SPAD_BANK_W = $clog2(SPAD_BANKS);
  localparam int unsigned SPAD_DEPTH = 1024;
  localparam int unsigned GRANULE_BYTES = 16;
  localparam int unsigned GRANULE_W = 8 * GRANULE_BYTES;
  localparam int unsigned GRANULE_OFFSET_W = $clog2(GRANULE_BYTES);
  localparam int unsigned GADDR_W = SPAD_ADDR_W - GRANULE_OFFSET_W;
  localparam int unsigned SPAD_RD_LATENCY = 3;
  localparam int unsigned SPAD_REQUESTERS = 4;
  localparam int unsigned UNPACK_GRANULES = 8;
  localparam int unsigned PACK_GRANULES = 16;
  localparam int unsigned DMA_GRANULES = 2;

  typedef logic [GADDR_W-1:0] gaddr_t;
  typedef logic [GRANULE_W-1:0] granule_t;

  typedef enum logic [1:0] {
    SPAD_REQ_UNPACK_A = 2'd0,
    SPAD_REQ_UNPACK_B = 2'd1,
    SPAD_REQ_PACK     = 2'd2,
    SPAD_REQ_DMA      = 2'd3
  } spad_requester_e;

  // accumulator read latency
  localparam int unsigned ACC_RD_LATENCY = 2;

  // axi widths
  localparam int unsigned AXI_ADDR_W = 48;
  localparam int unsigned AXI_DATA_W = 256;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_BEAT_BYTES = AXI_DATA_W / 8;
  localparam int unsigned AXI_MAX_BEATS = 16;
  localparam int unsigned AXI_MAX_OUTSTANDING = 16;
  localparam int unsigned DMA_ERR_LOG_DEPTH = 8;

  typedef enum logic [1:0] {
    AXI_RESP_OKAY   = 2'b00,
    AXI_RESP_EXOKAY = 2'b01,
    AXI_RESP_SLVERR = 2'b10,
    AXI_RESP_DECERR = 2'b11
  } axi_resp_e;

  // stochastic rounding generators
  localparam int unsigned SR_STATE_W = 32;
  localparam int unsigned SR_RAND_W = 16;
  localparam logic [SR_STATE_W-1:0] SR_MATH_KEY_STEP = 32'h9e37_79b9;
  localparam logic [SR_STATE_W-1:0] SR_PACK_KEY_STEP = 32'h85eb_ca6b;

  typedef logic [SR_STATE_W-1:0] sr_state_t;
  typedef logic [SR_RAND_W-1:0] sr_rand_t;

  // lane constant K(l), odd multiple so distinct and nonzero for every lane
  function automatic sr_state_t sr_lane_key(sr_state_t key_step, int unsigned lane);
    return key_step * sr_state_t'(lane + 1);
  endfunction

  function automatic sr_state_t sr_xorshift(sr_state_t state);
    sr_state_t next;
    next = state ^ (state << 13);
    next = next ^ (next >> 17);
    next = next ^ (next << 5);
    return next;
  endfunction

  // seeding of one generator with the command's seed
  typedef struct packed {
    logic      load;
    sr_state_t seed;
  } sr_seed_t;

  // command store and semaphores
  localparam int unsigned TAG_W = 8;
  localparam int unsigned CMD_WORDS = 8;
  localparam int unsigned CMD_W = 32 * CMD_WORDS;
  localparam int unsigned CMD_DEPTH = 64;
  localparam int unsigned CMD_PTR_W = $clog2(CMD_DEPTH);
  localparam int unsigned CMD_COUNT_W = CMD_PTR_W + 1;
  localparam int unsigned SEM_COUNT = 8;
  localparam int unsigned SEM_IDX_W = $clog2(SEM_COUNT);
  localparam int unsigned SEM_W = 4;

  typedef logic [CMD_W-1:0] cmd_t;

  // engines and command lists
  localparam int unsigned ENGINES = 5;

  typedef enum logic [2:0] {
    ENG_DMA      = 3'd0,
    ENG_UNPACK_A = 3'd1,
    ENG_UNPACK_B = 3'd2,
    ENG_MATH     = 3'd3,
    ENG_PACK     = 3'd4
  } engine_e;

  typedef enum logic [3:0] {
    OPC_DMA    = 4'd1,
    OPC_UNPACK = 4'd2,
    OPC_MATH   = 4'd3,
    OPC_PACK   = 4'd4
  } opcode_e;

  typedef enum logic [2:0] {
    IN_BF16     = 3'd0,
    IN_FP16     = 3'd1,
    IN_FP32     = 3'd2,
    IN_FP8_E4M3 = 3'd3,
    IN_FP8_E5M2 = 3'd4,
    IN_INT8     = 3'd5
  } in_fmt_e;

  typedef enum logic [1:0] {
    MOP_MATMUL = 2'd0,
    MOP_ELWMUL = 2'd1,
    MOP_ELWADD = 2'd2,
    MOP_ELWSUB = 2'd3
  } math_op_e;

  // operand exponent style, fp16 unrebiased
  typedef enum logic [1:0] {
    OPND_EXP8 = 2'd0,
    OPND_FP16 = 2'd1,
    OPND_INT8 = 2'd2
  } opnd_fmt_e;

  typedef enum logic [1:0] {
    ACC_FP32  = 2'd0,
    ACC_BF16  = 2'd1,
    ACC_FP16  = 2'd2,
    ACC_INT32 = 2'd3
  } acc_fmt_e;

  typedef enum logic [2:0] {
    OUT_FP32     = 3'd0,
    OUT_BF16     = 3'd1,
    OUT_FP16     = 3'd2,
    OUT_FP8_E4M3 = 3'd3,
    OUT_FP8_E5M2 = 3'd4,
    OUT_INT8     = 3'd5,
    OUT_INT32    = 3'd6
  } out_fmt_e;

  // command head word
  typedef struct packed {
    logic [7:0]       spec;
    logic [TAG_W-1:0] tag;
    logic [2:0]       reserved;
    logic             irq;
    logic [2:0]       post_sem;
    logic             post_en;
    logic [2:0]       wait_sem;
    logic             wait_en;
    opcode_e          opcode;
  } cmd_head_t;

  typedef struct packed {
    logic [6:0] reserved;
    logic       dir_store;
  } dma_spec_t;

  typedef struct packed {
    logic [31:0]            reserved7;
    logic [12:0]            reserved6;
    logic [SPAD_ADDR_W-1:0] spad_stride;
    logic [31:0]            axi_stride;
    logic [15:0]            rows;
    logic [15:0]            row_bytes;
    logic [12:0]            reserved3;
    logic [SPAD_ADDR_W-1:0] spad_addr;
    logic [15:0]            reserved2;
    logic [AXI_ADDR_W-1:0]  axi_addr;
    cmd_head_t              head;
  } dma_cmd_t;

  typedef struct packed {
    logic [1:0] reserved;
    logic       release_step;
    logic       transpose;
    in_fmt_e    in_fmt;
    logic       unit_b;
  } unpack_spec_t;

  typedef struct packed {
    logic [31:0]            reserved7;
    logic [15:0]            k_steps;
    logic [4:0]             reserved6b;
    logic [2:0]             first_slot;
    logic [3:0]             reserved6a;
    logic [3:0]             count;
    logic [12:0]            reserved5;
    logic [SPAD_ADDR_W-1:0] scale_addr;
    logic [12:0]            reserved4;
    logic [SPAD_ADDR_W-1:0] step_stride;
    logic [12:0]            reserved3;
    logic [SPAD_ADDR_W-1:0] slot_stride;
    logic [12:0]            reserved2;
    logic [SPAD_ADDR_W-1:0] row_stride;
    logic [12:0]            reserved1;
    logic [SPAD_ADDR_W-1:0] spad_addr;
    cmd_head_t              head;
  } unpack_cmd_t;

  typedef struct packed {
    logic      release_step;
    logic      clear;
    acc_fmt_e  acc_fmt;
    opnd_fmt_e opnd_fmt;
    math_op_e  op;
  } math_spec_t;

  typedef struct packed {
    logic [SR_STATE_W-1:0]  seed;
    logic [31:0]            reserved6;
    logic [31:0]            reserved5;
    logic [1:0]             reserved4c;
    logic [5:0]             a_stride;
    logic [1:0]             reserved4b;
    logic [5:0]             a_base;
    logic [4:0]             reserved4a2;
    logic [2:0]             b_stride;
    logic [4:0]             reserved4a;
    logic [2:0]             b_base;
    logic [10:0]            reserved3c;
    logic [ACC_BLOCK_W-1:0] n_stride;
    logic [2:0]             reserved3b;
    logic [ACC_BLOCK_W-1:0] m_stride;
    logic [2:0]             reserved3a;
    logic [ACC_BLOCK_W-1:0] acc_base;
    logic [15:0]            reserved2;
    logic [15:0]            k_steps;
    logic [1:0]             reserved1e;
    logic                   reseed;
    logic                   stochastic;
    logic [2:0]             reserved1d;
    logic                   half;
    logic [4:0]             reserved1c;
    logic [2:0]             n_count;
    logic [3:0]             reserved1b;
    logic [3:0]             m_count;
    logic [4:0]             reserved1a;
    logic [2:0]             passes;
    cmd_head_t              head;
  } math_cmd_t;

  // math command limits
  localparam int unsigned MATH_PASSES_MAX = 4;
  localparam int unsigned MATH_M_MAX = 8;
  localparam int unsigned MATH_N_MAX = 4;

  typedef struct packed {
    logic     stochastic;
    logic     relu;
    out_fmt_e out_fmt;
    acc_fmt_e slot_fmt;
    logic     half;
  } pack_spec_t;

  typedef struct packed {
    logic [SR_STATE_W-1:0]  seed;
    logic [31:0]            reserved6;
    logic [12:0]            reserved5;
    logic [SPAD_ADDR_W-1:0] scale_addr;
    logic [12:0]            reserved4;
    logic [SPAD_ADDR_W-1:0] row_stride;
    logic [12:0]            reserved3;
    logic [SPAD_ADDR_W-1:0] spad_addr;
    logic [18:0]            reserved2b;
    logic [ACC_BLOCK_W-1:0] n_stride;
    logic [2:0]             reserved2a;
    logic [ACC_BLOCK_W-1:0] m_stride;
    logic                   reseed;
    logic [8:0]             reserved1c;
    logic [5:0]             n_count;
    logic [1:0]             reserved1b;
    logic [5:0]             m_count;
    logic [2:0]             reserved1a;
    logic [ACC_BLOCK_W-1:0] acc_base;
    cmd_head_t              head;
  } pack_cmd_t;

  // push refusal reason
  typedef enum logic [3:0] {
    REFUSE_NONE      = 4'd0,
    REFUSE_FULL      = 4'd1,
    REFUSE_OPCODE    = 4'd2,
    REFUSE_FORMAT    = 4'd3,
    REFUSE_COUNT     = 4'd4,
    REFUSE_ALIGN     = 4'd5,
    REFUSE_LIST_FULL = 4'd6
  } refuse_e;

  // engine completion
  typedef struct packed {
    logic                 error;
    logic                 post_en;
    logic [SEM_IDX_W-1:0] post_sem;
    logic                 irq;
    logic [TAG_W-1:0]     tag;
  } done_t;

  // host semaphore access
  typedef enum logic [0:0] {
    SEM_OP_WRITE = 1'd0,
    SEM_OP_POST  = 1'd1
  } sem_op_e;

  typedef struct packed {
    sem_op_e              op;
    logic [SEM_IDX_W-1:0] idx;
    logic [SEM_W-1:0]     value;
    logic [SEM_W-1:0]     max;
  } sem_host_req_t;

  // operand file write
  localparam int unsigned UNPACK_WR_ROWS = 8;

  typedef struct packed {
    logic                valid;
    logic                column;
    logic [2:0]          slot;
    logic [3:0]          index;
    operand_t [COLS-1:0] data;
  } srf_wr_t;

  // issued math instruction
  localparam int unsigned PHASE_W = 2;

  typedef struct packed {
    logic                   valid;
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
  } math_issue_t;

  // accumulator write
  typedef struct packed {
    logic                   valid;
    logic                   half;
    logic [ACC_BLOCK_W-1:0] block;
    logic                   last;
  } acc_wr_t;

  typedef struct packed {
    logic                   valid;
    logic                   half;
    logic [ACC_BLOCK_W-1:0] block;
  } acc_rd_t;

  // result cycle counts
  localparam int unsigned RESULT_COUNT_W = 8;

  // status events into the csr
  typedef struct packed {
    logic nan_inf;
    logic scale_sat;
    logic fp8_flush;
  } unpack_evt_t;

  typedef struct packed {
    logic                  valid;
    logic [TAG_W-1:0]      tag;
    axi_resp_e             resp;
    logic [AXI_ADDR_W-1:0] addr;
  } dma_err_t;

  typedef struct packed {
    logic active;
    logic issue;
    logic stall_bank;
    logic stall_hazard;
    logic empty;
  } math_perf_t;

endpackage
