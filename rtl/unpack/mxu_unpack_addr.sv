`include "mxu_assert.svh"

module mxu_unpack_addr
  import mxu_pkg::*;
  import mxu_unpack_pkg::*;
#(
  parameter int unsigned ROWS = 8,
  parameter bit UNIT_B = 1'b0,
  parameter int unsigned WR_ROWS = UNPACK_WR_ROWS,
  // beat record type
  parameter type beat_t = logic,
  localparam int unsigned SLOTS = unpack_slots(WR_ROWS),
  localparam int unsigned FP8_ROWS = unpack_fp8_rows(WR_ROWS)
) (
  input logic clk_i,
  input logic rst_ni,

  // command handshake
  input  cmd_t cmd_i,
  input  logic cmd_start_i,
  output logic next_valid_o,

  // beat to request
  output logic               beat_valid_o,
  output beat_t              beat_o,
  output gaddr_t [SLOTS-1:0] beat_addr_o,
  input  logic               beat_take_i
);

  localparam int unsigned TILE_ROWS = UNIT_B ? ROWS : KDIM;
  localparam int unsigned RATE_CAP = unpack_rate_cap(TILE_ROWS, WR_ROWS);
  localparam int unsigned OFFSET_W = UNPACK_OFFSET_W;
  localparam int unsigned FP8_RATE = $clog2(FP8_ROWS);
  localparam int unsigned SCALE_OFFSETS = (FP8_ROWS > 1) ? FP8_ROWS - 1 : 1;
  localparam int unsigned SCALE_SLOT = SLOTS - FP8_ROWS;
  localparam int unsigned BANK_W = SPAD_BANK_W;

  // walked job fields
  typedef struct packed {
    in_fmt_e                          fmt;
    logic                             transpose;
    logic                             release_step;
    gaddr_t                           slot_stride;
    gaddr_t                           step_stride;
    logic [3:0]                       count;
    logic [2:0]                       first_slot;
    logic [15:0]                      k_steps;
    unpack_offset_t                   group_stride;
    unpack_offset_t [SCALE_OFFSETS:1] scale_offset;
  } walk_t;

  // rows per beat, the largest power of two whose rows land in distinct banks
  function automatic logic [1:0] beat_rate(in_fmt_e fmt,
                                           unpack_offset_t [UNPACK_OFFSETS-1:0] row_offset);
    logic [       1:0] rate;
    logic [       2:0] limit;
    logic [  BANK_W:0] granules;
    logic [BANK_W-1:0] bank;
    logic              fits;
    granules = (BANK_W + 1)'(1'b1) << granule_log(fmt);
    limit    = is_fp8(fmt) ? 3'(FP8_RATE) : 3'(UNPACK_MAX_RATE) - 3'(granule_log(fmt));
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
  // reserved bits and the unit field are ignored
  // verilator lint_off UNUSEDSIGNAL
  unpack_cmd_t    cmd;
  unpack_spec_t   spec;
  // verilator lint_on UNUSEDSIGNAL
  unpack_offset_t stride;
  unpack_job_t    job_in;
  logic           next_valid_q;
  unpack_job_t    next_job_q;

  assign cmd    = unpack_cmd_t'(cmd_i);
  assign spec   = unpack_spec_t'(cmd.head.spec);
  assign stride = OFFSET_W'(cmd.row_stride[SPAD_ADDR_W-1:4]);

  always_comb begin
    job_in                = '0;
    job_in.fmt            = spec.in_fmt;
    job_in.transpose      = spec.transpose && !UNIT_B;
    job_in.release_step   = spec.release_step;
    job_in.base           = cmd.spad_addr[SPAD_ADDR_W-1:4];
    job_in.slot_stride    = cmd.slot_stride[SPAD_ADDR_W-1:4];
    job_in.step_stride    = cmd.step_stride[SPAD_ADDR_W-1:4];
    job_in.scale_position = {cmd.scale_addr, 1'b0};
    job_in.count          = cmd.count;
    job_in.first_slot     = cmd.first_slot;
    job_in.k_steps        = cmd.k_steps;
    job_in.row_offset[0]  = '0;
    job_in.row_offset[1]  = stride;
    job_in.row_offset[2]  = stride << 1;
    job_in.row_offset[3]  = (stride << 1) + stride;
    job_in.row_offset[4]  = stride << 2;
    job_in.row_offset[5]  = (stride << 2) + stride;
    job_in.row_offset[6]  = (stride << 2) + (stride << 1);
    job_in.row_offset[7]  = (stride << 3) - stride;
    job_in.row_offset[8]  = stride << 3;
  end

  // walk state
  logic                          address_valid_q;
  walk_t                         address_job_q;
  walk_t                         load_job;
  logic           [         1:0] address_rate_q;
  gaddr_t         [   SLOTS-1:0] address_slot_offset_q;
  logic           [   SLOTS-1:0] address_need_q;
  logic           [        15:0] address_step_q;
  logic           [         3:0] address_tile_q;
  logic           [         3:0] address_group_q;
  gaddr_t                        address_step_base_q;
  gaddr_t                        address_tile_base_q;
  gaddr_t                        address_row_base_q;
  unpack_offset_t                address_step_position_q;
  unpack_offset_t                address_tile_position_q;
  unpack_offset_t                address_row_position_q;
  logic                          address_load;
  logic           [         1:0] load_rate;
  gaddr_t         [   SLOTS-1:0] load_slot_offset;
  logic           [   SLOTS-1:0] load_need;

  logic           [         3:0] group_last;
  logic                          group_last_hit;
  logic                          tile_last_hit;
  logic                          step_last_hit;
  beat_t                         beat;
  gaddr_t         [   SLOTS-1:0] beat_addr;
  unpack_offset_t [FP8_ROWS-1:0] scale_position;
  gaddr_t         [FP8_ROWS-1:0] scale_addr;

  // next command register
  assign address_load = next_valid_q && (!address_valid_q || (beat_take_i && beat.cmd_last));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_valid_q <= 1'b0;
    end else if (cmd_start_i) begin
      next_valid_q <= 1'b1;
    end else if (address_load) begin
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
    logic [1:0] granule_count_log;
    logic [2:0] row;
    load_rate = beat_rate(next_job_q.fmt, next_job_q.row_offset);
    granule_count_log = granule_log(next_job_q.fmt);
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
        row = 3'(p >> granule_count_log);
        load_slot_offset[p] = next_job_q.row_offset[row][GADDR_W-1:0] + GADDR_W'(p & ((1 << granule_count_log) - 1));
        load_need[p] = (32'(row) < (1 << load_rate));
      end
    end
  end

  // beat formation
  assign group_last     = 4'((TILE_ROWS >> address_rate_q) - 1);
  assign group_last_hit = (address_group_q == group_last);
  assign tile_last_hit  = (address_tile_q == address_job_q.count - 4'd1);
  assign step_last_hit  = (address_step_q == address_job_q.k_steps - 16'd1);

  always_comb begin
    beat              = '0;
    beat.need         = address_need_q;
    beat.slot         = address_job_q.first_slot + address_tile_q[2:0];
    beat.row          = address_group_q << address_rate_q;
    beat.fmt          = address_job_q.fmt;
    beat.transpose    = address_job_q.transpose;
    beat.release_step = address_job_q.release_step;
    beat.step_last    = group_last_hit && tile_last_hit;
    beat.cmd_last     = group_last_hit && tile_last_hit && step_last_hit;
    for (int unsigned d = 0; d < UNPACK_WR_ROWS; d++) begin
      beat.rows[d] = (d < WR_ROWS) && (d < (1 << address_rate_q));
    end
    for (int unsigned p = 0; p < SLOTS; p++) begin
      beat_addr[p] = address_row_base_q + address_slot_offset_q[p];
    end

    // fp8 scale granules
    for (int unsigned d = 0; d < FP8_ROWS; d++) begin
      scale_position[d]  = address_row_position_q + ((d == 0) ? '0 : address_job_q.scale_offset[d]);
      scale_addr[d]      = scale_position[d][OFFSET_W-1:5];
      beat.scale_byte[d] = scale_position[d][4:1];
    end
    for (int unsigned d = 0; d < FP8_ROWS; d++) begin
      beat.scale_slot[d] = 2'(d);
      for (int i = int'(d) - 1; i >= 0; i--) begin
        if (scale_addr[i] == scale_addr[d]) begin
          beat.scale_slot[d] = 2'(unsigned'(i));
        end
      end
      if (is_fp8(address_job_q.fmt)) begin
        beat_addr[SCALE_SLOT+d] = scale_addr[d];
        beat.need[SCALE_SLOT+d] = beat.rows[d] && (beat.scale_slot[d] == 2'(d));
      end
    end
  end

  // walk counters
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      address_valid_q <= 1'b0;
      address_step_q  <= '0;
      address_tile_q  <= '0;
      address_group_q <= '0;
    end else if (address_load) begin
      address_valid_q <= 1'b1;
      address_step_q  <= '0;
      address_tile_q  <= '0;
      address_group_q <= '0;
    end else if (beat_take_i) begin
      if (!group_last_hit) begin
        address_group_q <= address_group_q + 4'd1;
      end else begin
        address_group_q <= '0;
        if (!tile_last_hit) begin
          address_tile_q <= address_tile_q + 4'd1;
        end else begin
          address_tile_q <= '0;
          if (!step_last_hit) begin
            address_step_q <= address_step_q + 16'd1;
          end else begin
            address_valid_q <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (address_load) begin
      address_job_q           <= load_job;
      address_rate_q          <= load_rate;
      address_slot_offset_q   <= load_slot_offset;
      address_need_q          <= load_need;
      address_step_base_q     <= next_job_q.base;
      address_tile_base_q     <= next_job_q.base;
      address_row_base_q      <= next_job_q.base;
      address_step_position_q <= next_job_q.scale_position;
      address_tile_position_q <= next_job_q.scale_position;
      address_row_position_q  <= next_job_q.scale_position;
    end else if (beat_take_i) begin
      if (!group_last_hit) begin
        address_row_base_q     <= address_row_base_q + address_job_q.group_stride[GADDR_W-1:0];
        address_row_position_q <= address_row_position_q + address_job_q.group_stride;
      end else if (!tile_last_hit) begin
        address_tile_base_q     <= address_tile_base_q + address_job_q.slot_stride;
        address_row_base_q      <= address_tile_base_q + address_job_q.slot_stride;
        address_tile_position_q <= address_tile_position_q + OFFSET_W'(address_job_q.slot_stride);
        address_row_position_q  <= address_tile_position_q + OFFSET_W'(address_job_q.slot_stride);
      end else begin
        address_step_base_q     <= address_step_base_q + address_job_q.step_stride;
        address_tile_base_q     <= address_step_base_q + address_job_q.step_stride;
        address_row_base_q      <= address_step_base_q + address_job_q.step_stride;
        address_step_position_q <= address_step_position_q + OFFSET_W'(address_job_q.step_stride);
        address_tile_position_q <= address_step_position_q + OFFSET_W'(address_job_q.step_stride);
        address_row_position_q  <= address_step_position_q + OFFSET_W'(address_job_q.step_stride);
      end
    end
  end

  assign next_valid_o = next_valid_q;
  assign beat_valid_o = address_valid_q;
  assign beat_o       = beat;
  assign beat_addr_o  = beat_addr;

  // walk checks
  `MXU_ASSERT(unpack_addr_take_valid, beat_take_i |-> address_valid_q)
  `MXU_ASSERT(unpack_addr_start_empty, cmd_start_i |-> !next_valid_q)
  `MXU_ASSERT(unpack_addr_job_shape,
              address_valid_q |-> (address_job_q.count != '0 && address_job_q.k_steps != '0))
  `MXU_ASSERT(unpack_addr_need_one, address_valid_q |-> (beat.need != '0))
  `MXU_ASSERT_KNOWN(unpack_addr_ctrl_known, {next_valid_q, address_valid_q, address_load})

endmodule
