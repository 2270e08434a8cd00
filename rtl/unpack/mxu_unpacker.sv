`include "mxu_assert.svh"

module mxu_unpacker
  import mxu_pkg::*;
#(
  parameter int unsigned ROWS      = 8,
  parameter bit          UNIT_B    = 1'b0,
  parameter int unsigned WR_ROWS   = UNPACK_WR_ROWS,
  parameter int unsigned BUF_BEATS = 6
) (
  input logic clk_i,
  // verilator lint_off SYNCASYNCNET
  // the reset also disables the concurrent assertions, which counts as a synchronous use
  input logic rst_ni,
  // verilator lint_on SYNCASYNCNET

  // command
  input  cmd_t  cmd_i,
  input  logic  cmd_start_i,
  output logic  cmd_ready_o,
  output logic  done_valid_o,
  output done_t done_o,
  input  logic  done_ready_i,
  output logic  busy_o,

  // scratchpad read port
  output logic     [UNPACK_GRANULES-1:0] spad_valid_o,
  output gaddr_t   [UNPACK_GRANULES-1:0] spad_addr_o,
  input  logic     [UNPACK_GRANULES-1:0] spad_gnt_i,
  input  logic     [UNPACK_GRANULES-1:0] spad_rvalid_i,
  input  granule_t [UNPACK_GRANULES-1:0] spad_rdata_i,

  // operand file
  output srf_wr_t [UNPACK_WR_ROWS-1:0] srf_wr_o,
  output logic                         srf_step_done_o,
  input  logic                         srf_free_i,
  input  logic                         srf_free_next_i,

  output unpack_evt_t evt_o
);

  // granule slots of the widest beat
  localparam int unsigned FP32_GRANULES = 4;
  localparam int unsigned SLOTS =
      (FP32_GRANULES * WR_ROWS < UNPACK_GRANULES) ? FP32_GRANULES * WR_ROWS : UNPACK_GRANULES;
  localparam int unsigned TILE_ROWS = UNIT_B ? ROWS : KDIM;
  localparam int unsigned TILE_ROWS_LOG = $clog2(TILE_ROWS);
  localparam int unsigned WR_ROWS_LOG = $clog2(WR_ROWS);
  localparam int unsigned MAX_RATE = 3;
  localparam int unsigned RATE_CAP = (TILE_ROWS_LOG < WR_ROWS_LOG) ? TILE_ROWS_LOG : WR_ROWS_LOG;
  localparam int unsigned OFFSETS = (1 << MAX_RATE) + 1;
  localparam int unsigned OFFSET_W = SPAD_ADDR_W + 1;
  localparam int unsigned FP8_ROWS = (WR_ROWS < 4) ? WR_ROWS : 4;
  localparam int unsigned FP8_RATE = $clog2(FP8_ROWS);
  localparam int unsigned SCALE_OFFSETS = (FP8_ROWS > 1) ? FP8_ROWS - 1 : 1;
  localparam int unsigned SCALE_SLOT = SLOTS - FP8_ROWS;
  localparam int unsigned BUF_IDX_W = $clog2(BUF_BEATS);
  localparam int unsigned BUF_CNT_W = $clog2(BUF_BEATS + 1);
  localparam int unsigned DONE_DEPTH = 4;
  localparam int unsigned DONE_IDX_W = $clog2(DONE_DEPTH);
  localparam int unsigned DONE_CNT_W = $clog2(DONE_DEPTH + 1);
  localparam int unsigned ROW_BYTES = 4 * COLS;
  localparam int unsigned BANK_W = SPAD_BANK_W;
  localparam int unsigned PORT_W = $clog2(UNPACK_WR_ROWS);
  localparam logic [PORT_W-1:0] ROW_MASK = PORT_W'(WR_ROWS - 1);
  localparam int unsigned INDEX_W = $bits(srf_wr_o[0].index);

  // offsets are kept one bit wider than a byte address because fp8 scale positions count
  // half bytes of the scale array
  typedef logic [OFFSET_W-1:0] offset_t;

  typedef struct packed {
    in_fmt_e               fmt;
    logic                  transpose;
    logic                  release_step;
    gaddr_t                base;
    gaddr_t                slot_stride;
    gaddr_t                step_stride;
    offset_t               scale_pos;
    logic [3:0]            count;
    logic [2:0]            first_slot;
    logic [15:0]           k_steps;
    offset_t [OFFSETS-1:0] row_offset;
  } job_t;

  // what the address generator keeps of a job while walking it
  typedef struct packed {
    in_fmt_e                   fmt;
    logic                      transpose;
    logic                      release_step;
    gaddr_t                    slot_stride;
    gaddr_t                    step_stride;
    logic [3:0]                count;
    logic [2:0]                first_slot;
    logic [15:0]               k_steps;
    offset_t                   group_stride;
    offset_t [SCALE_OFFSETS:1] scale_offset;
  } walk_t;

  typedef struct packed {
    logic [SLOTS-1:0]          need;
    logic [2:0]                slot;
    logic [3:0]                row;
    logic [UNPACK_WR_ROWS-1:0] rows;
    in_fmt_e                   fmt;
    logic                      transpose;
    logic                      step_last;
    logic                      release_step;
    logic                      cmd_last;
    logic [FP8_ROWS-1:0][1:0]  scale_slot;
    logic [FP8_ROWS-1:0][3:0]  scale_byte;
  } beat_t;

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

  // rows per beat: the largest power of two whose rows land in distinct banks; rows d
  // apart start d * stride mod 32 banks apart and each covers granules consecutive banks
  function automatic logic [1:0] beat_rate(in_fmt_e fmt, offset_t [OFFSETS-1:0] row_offset);
    logic [       1:0] rate;
    logic [       2:0] limit;
    logic [  BANK_W:0] granules;
    logic [BANK_W-1:0] bank;
    logic              fits;
    granules = (BANK_W + 1)'(1'b1) << granule_log(fmt);
    limit    = is_fp8(fmt) ? 3'(FP8_RATE) : 3'(MAX_RATE) - 3'(granule_log(fmt));
    if (limit > 3'(RATE_CAP)) begin
      limit = 3'(RATE_CAP);
    end
    rate = '0;
    for (int unsigned r = 1; r <= RATE_CAP; r++) begin
      fits = (3'(r) <= limit);
      for (int unsigned d = 1; d < (1 << r); d++) begin
        bank = row_offset[d][BANK_W-1:0];
        if ({1'b0, bank} < granules || {1'b0, bank} > (BANK_W + 1)'(SPAD_BANKS) - granules) begin
          fits = 1'b0;
        end
      end
      if (fits) begin
        rate = 2'(r);
      end
    end
    return rate;
  endfunction

  // command capture
  // reserved command bits and the unit field (the list already names the unpacker) are
  // ignored
  // verilator lint_off UNUSEDSIGNAL
  unpack_cmd_t  cmd;
  unpack_spec_t spec;
  // verilator lint_on UNUSEDSIGNAL
  offset_t      stride;
  job_t         job_in;
  logic         next_valid_q;
  job_t         next_job_q;

  assign cmd    = unpack_cmd_t'(cmd_i);
  assign spec   = unpack_spec_t'(cmd.head.spec);
  assign stride = OFFSET_W'(cmd.row_stride[SPAD_ADDR_W-1:4]);

  always_comb begin
    job_in               = '0;
    job_in.fmt           = spec.in_fmt;
    job_in.transpose     = spec.transpose && !UNIT_B;
    job_in.release_step  = spec.release_step;
    job_in.base          = cmd.spad_addr[SPAD_ADDR_W-1:4];
    job_in.slot_stride   = cmd.slot_stride[SPAD_ADDR_W-1:4];
    job_in.step_stride   = cmd.step_stride[SPAD_ADDR_W-1:4];
    job_in.scale_pos     = {cmd.scale_addr, 1'b0};
    job_in.count         = cmd.count;
    job_in.first_slot    = cmd.first_slot;
    job_in.k_steps       = cmd.k_steps;
    job_in.row_offset[0] = '0;
    job_in.row_offset[1] = stride;
    job_in.row_offset[2] = stride << 1;
    job_in.row_offset[3] = (stride << 1) + stride;
    job_in.row_offset[4] = stride << 2;
    job_in.row_offset[5] = (stride << 2) + stride;
    job_in.row_offset[6] = (stride << 2) + (stride << 1);
    job_in.row_offset[7] = (stride << 3) - stride;
    job_in.row_offset[8] = stride << 3;
  end

  // address generator
  logic                                              ag_valid_q;
  walk_t                                             ag_job_q;
  walk_t                                             load_job;
  logic        [               1:0]                  ag_rate_q;
  gaddr_t      [         SLOTS-1:0]                  ag_slot_offset_q;
  logic        [         SLOTS-1:0]                  ag_need_q;
  logic        [              15:0]                  ag_step_q;
  logic        [               3:0]                  ag_tile_q;
  logic        [               3:0]                  ag_group_q;
  gaddr_t                                            ag_step_addr_q;
  gaddr_t                                            ag_tile_addr_q;
  gaddr_t                                            ag_row_addr_q;
  offset_t                                           ag_step_pos_q;
  offset_t                                           ag_tile_pos_q;
  offset_t                                           ag_row_pos_q;
  logic                                              ag_load;
  logic        [               1:0]                  load_rate;
  gaddr_t      [         SLOTS-1:0]                  load_slot_offset;
  logic        [         SLOTS-1:0]                  load_need;

  logic        [               3:0]                  group_last;
  logic                                              group_last_hit;
  logic                                              tile_last_hit;
  logic                                              step_last_hit;
  beat_t                                             beat;
  gaddr_t      [         SLOTS-1:0]                  beat_addr;
  offset_t     [      FP8_ROWS-1:0]                  scale_pos;
  gaddr_t      [      FP8_ROWS-1:0]                  scale_gaddr;
  logic                                              beat_take;

  // scratchpad request
  gaddr_t      [         SLOTS-1:0]                  req_addr_q;
  logic        [         SLOTS-1:0]                  req_pend_q;
  logic        [         SLOTS-1:0]                  present;
  logic        [         SLOTS-1:0]                  granted;
  logic        [         SLOTS-1:0]                  req_left;
  logic        [         SLOTS-1:0]                  slot_gnt;
  logic        [         SLOTS-1:0]                  slot_rvalid;
  granule_t    [         SLOTS-1:0]                  slot_rdata;

  // beat buffer
  granule_t    [     BUF_BEATS-1:0][      SLOTS-1:0] buf_data_q;
  beat_t       [     BUF_BEATS-1:0]                  buf_beat_q;
  logic        [     BUF_IDX_W-1:0]                  alloc_ptr_q;
  logic        [     BUF_IDX_W-1:0]                  fill_ptr_q;
  logic        [     BUF_IDX_W-1:0]                  read_ptr_q;
  logic        [     BUF_CNT_W-1:0]                  alloc_count_q;
  logic        [     BUF_CNT_W-1:0]                  ready_count_q;
  logic        [         SLOTS-1:0]                  got_q;
  logic        [         SLOTS-1:0]                  got_all;
  logic                                              fill_done;

  // operand file write
  beat_t                                             head;
  granule_t    [         SLOTS-1:0]                  head_data;
  logic        [               1:0]                  head_log;
  logic                                              armed_q;
  logic                                              can_write;
  logic                                              pop;
  logic                                              step_end;
  logic        [UNPACK_WR_ROWS-1:0]                  wr_valid_d;
  logic        [UNPACK_WR_ROWS-1:0]                  wr_valid_q;
  logic                                              wr_column_q;
  logic        [               2:0]                  wr_slot_q;
  logic        [INDEX_W-PORT_W-1:0]                  wr_upper_q;
  logic        [        PORT_W-1:0]                  wr_mask_q;
  logic        [        PORT_W-1:0]                  head_mask;
  logic                                              step_done_q;
  logic                                              complete_q;
  logic        [       WR_ROWS-1:0][8*ROW_BYTES-1:0] row_raw;
  logic        [       WR_ROWS-1:0][            7:0] row_scale;
  operand_t    [UNPACK_WR_ROWS-1:0][       COLS-1:0] row_operand;
  unpack_evt_t [UNPACK_WR_ROWS-1:0]                  row_evt;

  // completion
  done_t       [    DONE_DEPTH-1:0]                  done_q;
  logic        [    DONE_IDX_W-1:0]                  done_wr_ptr_q;
  logic        [    DONE_IDX_W-1:0]                  done_rd_ptr_q;
  logic        [    DONE_CNT_W-1:0]                  done_count_q;
  logic        [    DONE_CNT_W-1:0]                  done_ready_count_q;
  logic                                              done_pop;

  function automatic logic [BUF_IDX_W-1:0] buf_next(logic [BUF_IDX_W-1:0] idx);
    return (idx == BUF_IDX_W'(BUF_BEATS - 1)) ? '0 : idx + 1'b1;
  endfunction

  // next command register
  assign cmd_ready_o = !next_valid_q && (done_count_q < DONE_CNT_W'(DONE_DEPTH));
  assign ag_load     = next_valid_q && (!ag_valid_q || (beat_take && beat.cmd_last));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_valid_q <= 1'b0;
    end else if (cmd_start_i) begin
      next_valid_q <= 1'b1;
    end else if (ag_load) begin
      next_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cmd_start_i) begin
      next_job_q <= job_in;
    end
  end

  // per-command beat shape
  always_comb begin
    logic [1:0] gran_log;
    logic [2:0] row;
    load_rate = beat_rate(next_job_q.fmt, next_job_q.row_offset);
    gran_log = granule_log(next_job_q.fmt);
    row = '0;
    load_job = '{
        fmt: next_job_q.fmt,
        transpose: next_job_q.transpose,
        release_step: next_job_q.release_step,
        slot_stride: next_job_q.slot_stride,
        step_stride: next_job_q.step_stride,
        count: next_job_q.count,
        first_slot: next_job_q.first_slot,
        k_steps: next_job_q.k_steps,
        group_stride: next_job_q.row_offset[1<<load_rate],
        scale_offset: next_job_q.row_offset[SCALE_OFFSETS:1]
    };
    for (int unsigned p = 0; p < SLOTS; p++) begin
      if (is_fp8(next_job_q.fmt)) begin
        load_slot_offset[p] = (p < FP8_ROWS) ? next_job_q.row_offset[p][GADDR_W-1:0] : '0;
        load_need[p]        = (p < FP8_ROWS) && (p < (1 << load_rate));
      end else begin
        row = 3'(p >> gran_log);
        load_slot_offset[p] = next_job_q.row_offset[row][GADDR_W-1:0] + GADDR_W'(p & ((1 << gran_log) - 1));
        load_need[p] = (32'(row) < (1 << load_rate));
      end
    end
  end

  // beat formation
  assign group_last     = 4'((TILE_ROWS >> ag_rate_q) - 1);
  assign group_last_hit = (ag_group_q == group_last);
  assign tile_last_hit  = (ag_tile_q == ag_job_q.count - 4'd1);
  assign step_last_hit  = (ag_step_q == ag_job_q.k_steps - 16'd1);

  always_comb begin
    beat              = '0;
    beat.need         = ag_need_q;
    beat.slot         = ag_job_q.first_slot + ag_tile_q[2:0];
    beat.row          = ag_group_q << ag_rate_q;
    beat.fmt          = ag_job_q.fmt;
    beat.transpose    = ag_job_q.transpose;
    beat.release_step = ag_job_q.release_step;
    beat.step_last    = group_last_hit && tile_last_hit;
    beat.cmd_last     = group_last_hit && tile_last_hit && step_last_hit;
    for (int unsigned d = 0; d < UNPACK_WR_ROWS; d++) begin
      beat.rows[d] = (d < WR_ROWS) && (d < (1 << ag_rate_q));
    end
    for (int unsigned p = 0; p < SLOTS; p++) begin
      beat_addr[p] = ag_row_addr_q + ag_slot_offset_q[p];
    end

    // one scale granule per fp8 row, requested once when rows share it
    for (int unsigned d = 0; d < FP8_ROWS; d++) begin
      scale_pos[d]       = ag_row_pos_q + ((d == 0) ? '0 : ag_job_q.scale_offset[d]);
      scale_gaddr[d]     = scale_pos[d][OFFSET_W-1:5];
      beat.scale_byte[d] = scale_pos[d][4:1];
    end
    for (int unsigned d = 0; d < FP8_ROWS; d++) begin
      beat.scale_slot[d] = 2'(d);
      for (int i = int'(d) - 1; i >= 0; i--) begin
        if (scale_gaddr[i] == scale_gaddr[d]) begin
          beat.scale_slot[d] = 2'(unsigned'(i));
        end
      end
      if (is_fp8(ag_job_q.fmt)) begin
        beat_addr[SCALE_SLOT+d] = scale_gaddr[d];
        beat.need[SCALE_SLOT+d] = beat.rows[d] && (beat.scale_slot[d] == 2'(d));
      end
    end
  end

  // address generator state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ag_valid_q <= 1'b0;
      ag_step_q  <= '0;
      ag_tile_q  <= '0;
      ag_group_q <= '0;
    end else if (ag_load) begin
      ag_valid_q <= 1'b1;
      ag_step_q  <= '0;
      ag_tile_q  <= '0;
      ag_group_q <= '0;
    end else if (beat_take) begin
      if (!group_last_hit) begin
        ag_group_q <= ag_group_q + 4'd1;
      end else begin
        ag_group_q <= '0;
        if (!tile_last_hit) begin
          ag_tile_q <= ag_tile_q + 4'd1;
        end else begin
          ag_tile_q <= '0;
          if (!step_last_hit) begin
            ag_step_q <= ag_step_q + 16'd1;
          end else begin
            ag_valid_q <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ag_load) begin
      ag_job_q         <= load_job;
      ag_rate_q        <= load_rate;
      ag_slot_offset_q <= load_slot_offset;
      ag_need_q        <= load_need;
      ag_step_addr_q   <= next_job_q.base;
      ag_tile_addr_q   <= next_job_q.base;
      ag_row_addr_q    <= next_job_q.base;
      ag_step_pos_q    <= next_job_q.scale_pos;
      ag_tile_pos_q    <= next_job_q.scale_pos;
      ag_row_pos_q     <= next_job_q.scale_pos;
    end else if (beat_take) begin
      if (!group_last_hit) begin
        ag_row_addr_q <= ag_row_addr_q + ag_job_q.group_stride[GADDR_W-1:0];
        ag_row_pos_q  <= ag_row_pos_q + ag_job_q.group_stride;
      end else if (!tile_last_hit) begin
        ag_tile_addr_q <= ag_tile_addr_q + ag_job_q.slot_stride;
        ag_row_addr_q  <= ag_tile_addr_q + ag_job_q.slot_stride;
        ag_tile_pos_q  <= ag_tile_pos_q + OFFSET_W'(ag_job_q.slot_stride);
        ag_row_pos_q   <= ag_tile_pos_q + OFFSET_W'(ag_job_q.slot_stride);
      end else begin
        ag_step_addr_q <= ag_step_addr_q + ag_job_q.step_stride;
        ag_tile_addr_q <= ag_step_addr_q + ag_job_q.step_stride;
        ag_row_addr_q  <= ag_step_addr_q + ag_job_q.step_stride;
        ag_step_pos_q  <= ag_step_pos_q + OFFSET_W'(ag_job_q.step_stride);
        ag_tile_pos_q  <= ag_step_pos_q + OFFSET_W'(ag_job_q.step_stride);
        ag_row_pos_q   <= ag_step_pos_q + OFFSET_W'(ag_job_q.step_stride);
      end
    end
  end

  // a slot waits while a lower pending slot uses its bank, which only happens for fp8
  // scale granules because the data granules of a beat are in distinct banks
  always_comb begin
    for (int unsigned p = 0; p < SLOTS; p++) begin
      present[p] = req_pend_q[p];
      for (int unsigned q = 0; q < p; q++) begin
        if (req_pend_q[q] && req_addr_q[q][BANK_W-1:0] == req_addr_q[p][BANK_W-1:0]) begin
          present[p] = 1'b0;
        end
      end
    end
  end

  assign spad_valid_o[SLOTS-1:0] = present;
  assign spad_addr_o[SLOTS-1:0]  = req_addr_q;
  assign slot_gnt                = spad_gnt_i[SLOTS-1:0];
  assign slot_rvalid             = spad_rvalid_i[SLOTS-1:0];
  assign slot_rdata              = spad_rdata_i[SLOTS-1:0];
  assign granted                 = present & slot_gnt;

  // a beat of fewer rows needs fewer granules, so the upper read ports stay idle
  if (SLOTS < UNPACK_GRANULES) begin : g_idle_slots
    logic unused_slots;

    assign spad_valid_o[UNPACK_GRANULES-1:SLOTS] = '0;
    assign spad_addr_o[UNPACK_GRANULES-1:SLOTS] = '0;
    assign unused_slots = ^{
        spad_gnt_i[UNPACK_GRANULES-1:SLOTS],
        spad_rvalid_i[UNPACK_GRANULES-1:SLOTS],
        spad_rdata_i[UNPACK_GRANULES-1:SLOTS]
    };

    `MXU_ASSERT(unpacker_idle_slots_quiet, spad_rvalid_i[UNPACK_GRANULES-1:SLOTS] == '0)
  end

  assign req_left  = req_pend_q & ~granted;
  assign beat_take = ag_valid_q && (req_left == '0) && (alloc_count_q < BUF_CNT_W'(BUF_BEATS));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_pend_q <= '0;
    end else begin
      req_pend_q <= beat_take ? beat.need : req_left;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_take) begin
      req_addr_q <= beat_addr;
    end
  end

  // beat buffer; read data returns in beat order because a beat is fully granted
  // before the next one is presented
  assign got_all   = got_q | slot_rvalid;
  assign fill_done = (slot_rvalid != '0) && (got_all == buf_beat_q[fill_ptr_q].need);

  always_ff @(posedge clk_i) begin
    if (beat_take) begin
      buf_beat_q[alloc_ptr_q] <= beat;
    end
    for (int unsigned p = 0; p < SLOTS; p++) begin
      if (slot_rvalid[p]) begin
        buf_data_q[fill_ptr_q][p] <= slot_rdata[p];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_ptr_q   <= '0;
      fill_ptr_q    <= '0;
      read_ptr_q    <= '0;
      alloc_count_q <= '0;
      ready_count_q <= '0;
      got_q         <= '0;
    end else begin
      if (beat_take) begin
        alloc_ptr_q <= buf_next(alloc_ptr_q);
      end
      if (fill_done) begin
        fill_ptr_q <= buf_next(fill_ptr_q);
        got_q      <= '0;
      end else begin
        got_q <= got_all;
      end
      if (pop) begin
        read_ptr_q <= buf_next(read_ptr_q);
      end
      alloc_count_q <= alloc_count_q + BUF_CNT_W'(beat_take) - BUF_CNT_W'(pop);
      ready_count_q <= ready_count_q + BUF_CNT_W'(fill_done) - BUF_CNT_W'(pop);
    end
  end

  // operand file write; in the cycle of a step_done pulse the free flag still names the
  // region just filled, so the next region's flag is used in that cycle
  assign head      = buf_beat_q[read_ptr_q];
  assign head_data = buf_data_q[read_ptr_q];
  assign head_log  = granule_log(head.fmt);
  assign can_write = armed_q || (step_done_q ? srf_free_next_i : srf_free_i);
  assign pop       = (ready_count_q != '0) && can_write;
  assign step_end  = pop && head.step_last && head.release_step;

  // write ports; a beat of 2^n rows starts at a multiple of 2^n, and its operand row i
  // leaves on port i mod 8, so the operand file decodes each row from one port only
  always_comb begin
    for (int unsigned b = 0; b < PORT_W; b++) begin
      head_mask[b] = head.rows[1<<b];
    end
  end

  always_comb begin
    for (int unsigned q = 0; q < UNPACK_WR_ROWS; q++) begin
      wr_valid_d[q] = pop && (((PORT_W'(q) ^ head.row[PORT_W-1:0]) & ~head_mask) == '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q     <= 1'b0;
      wr_valid_q  <= '0;
      step_done_q <= 1'b0;
      complete_q  <= 1'b0;
    end else begin
      armed_q     <= !step_end && can_write;
      wr_valid_q  <= wr_valid_d;
      step_done_q <= step_end;
      complete_q  <= pop && head.cmd_last;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pop) begin
      wr_column_q <= head.transpose;
      wr_slot_q   <= head.slot;
      wr_upper_q  <= head.row[INDEX_W-1:PORT_W];
      wr_mask_q   <= head_mask;
    end
  end

  // row data by element width; fp8 rows take their scale from a granule of the same beat
  always_comb begin
    for (int unsigned d = 0; d < WR_ROWS; d++) begin
      row_raw[d]   = '0;
      row_scale[d] = '0;
      for (int unsigned g = 0; g < 4; g++) begin
        case (head_log)
          2'd2: begin
            if (4 * d + g < SLOTS) begin
              row_raw[d][g*GRANULE_W+:GRANULE_W] = head_data[4*d+g];
            end
          end
          2'd1: begin
            if (g < 2 && 2 * d + g < SLOTS) begin
              row_raw[d][g*GRANULE_W+:GRANULE_W] = head_data[2*d+g];
            end
          end
          default: begin
            if (g == 0) begin
              row_raw[d][GRANULE_W-1:0] = head_data[d];
            end
          end
        endcase
      end
      if (d < FP8_ROWS) begin
        row_scale[d] = head_data[SCALE_SLOT+32'(head.scale_slot[d])][8*head.scale_byte[d]+:8];
      end
    end
  end

  for (genvar d = 0; d < UNPACK_WR_ROWS; d++) begin : g_row
    if (d < WR_ROWS) begin : g_conv
      mxu_unpack_conv u_conv (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .load_i (pop && head.rows[d]),
        .fmt_i  (head.fmt),
        .raw_i  (row_raw[d]),
        .scale_i(row_scale[d]),
        .row_o  (row_operand[d]),
        .evt_o  (row_evt[d])
      );
    end else begin : g_idle
      assign row_operand[d] = '0;
      assign row_evt[d]     = '0;
    end
  end

  for (genvar q = 0; q < UNPACK_WR_ROWS; q++) begin : g_port
    localparam logic [PORT_W-1:0] PORT = PORT_W'(q);

    assign srf_wr_o[q].valid  = wr_valid_q[q];
    assign srf_wr_o[q].column = wr_column_q;
    assign srf_wr_o[q].slot   = wr_slot_q;
    assign srf_wr_o[q].index  = {wr_upper_q, PORT};
    assign srf_wr_o[q].data   = row_operand[PORT&wr_mask_q&ROW_MASK];
  end

  always_comb begin
    evt_o = '0;
    for (int unsigned d = 0; d < UNPACK_WR_ROWS; d++) begin
      evt_o = evt_o | row_evt[d];
    end
  end

  assign srf_step_done_o = step_done_q;

  // completion records, in command order
  assign done_valid_o    = (done_ready_count_q != '0);
  assign done_o          = done_q[done_rd_ptr_q];
  assign done_pop        = done_valid_o && done_ready_i;
  assign busy_o          = (done_count_q != '0);

  always_ff @(posedge clk_i) begin
    if (cmd_start_i) begin
      done_q[done_wr_ptr_q] <= '{
          error: 1'b0,
          post_en: cmd.head.post_en,
          post_sem: cmd.head.post_sem,
          irq: cmd.head.irq,
          tag: cmd.head.tag
      };
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_wr_ptr_q      <= '0;
      done_rd_ptr_q      <= '0;
      done_count_q       <= '0;
      done_ready_count_q <= '0;
    end else begin
      if (cmd_start_i) begin
        done_wr_ptr_q <= done_wr_ptr_q + 1'b1;
      end
      if (done_pop) begin
        done_rd_ptr_q <= done_rd_ptr_q + 1'b1;
      end
      done_count_q       <= done_count_q + DONE_CNT_W'(cmd_start_i) - DONE_CNT_W'(done_pop);
      done_ready_count_q <= done_ready_count_q + DONE_CNT_W'(complete_q) - DONE_CNT_W'(done_pop);
    end
  end

  // checks
  if (WR_ROWS == 0 || (WR_ROWS & (WR_ROWS - 1)) != 0 || WR_ROWS > UNPACK_WR_ROWS) begin : g_wr_rows_check
    $error("WR_ROWS must be a power of two no larger than %0d", UNPACK_WR_ROWS);
  end

  if (BUF_BEATS < 2) begin : g_buf_beats_check
    $error("the beat buffer needs at least two beats");
  end

  logic bank_clash;

  always_comb begin
    bank_clash = 1'b0;
    for (int unsigned p = 0; p < SLOTS; p++) begin
      for (int unsigned q = 0; q < p; q++) begin
        if (present[p] && present[q] && req_addr_q[p][BANK_W-1:0] == req_addr_q[q][BANK_W-1:0]) begin
          bank_clash = 1'b1;
        end
      end
    end
  end

  `MXU_ASSERT(unpacker_bank_unique, !bank_clash)
  `MXU_ASSERT(unpacker_start_when_ready, cmd_start_i |-> cmd_ready_o)
  `MXU_ASSERT(unpacker_rvalid_expected,
              (slot_rvalid & ~(buf_beat_q[fill_ptr_q].need & ~got_q)) == '0)
  `MXU_ASSERT(unpacker_rvalid_allocated, (slot_rvalid != '0) |-> (alloc_count_q > ready_count_q))
  `MXU_ASSERT(unpacker_buffer_bound, alloc_count_q <= BUF_CNT_W'(BUF_BEATS))
  `MXU_ASSERT(unpacker_region_stays_free, armed_q |-> srf_free_i)
  `MXU_ASSERT(unpacker_done_stable, done_valid_o && !done_ready_i |=> done_valid_o && $stable
                                    (done_o))
  `MXU_ASSERT(unpacker_done_bound, done_ready_count_q <= done_count_q)
  `MXU_ASSERT(unpacker_job_shape, ag_valid_q |-> (ag_job_q.count != '0 && ag_job_q.k_steps != '0))
  `MXU_ASSERT_KNOWN(unpacker_ctrl_known, {spad_valid_o, srf_step_done_o, done_valid_o, cmd_ready_o})

  // ungranted granules are presented again
  logic [SLOTS-1:0] held_back;

  assign held_back = present & ~granted;

  `MXU_ASSERT(unpacker_ungranted_held, held_back != '0 |=> ((present & $past(held_back)) == $past
                                       (held_back)) && $stable(req_addr_q))

endmodule
