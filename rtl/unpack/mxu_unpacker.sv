`include "mxu_assert.svh"

module mxu_unpacker
  import mxu_pkg::*;
  import mxu_unpack_pkg::*;
#(
  parameter int unsigned ROWS      = 8,
  parameter bit          UNIT_B    = 1'b0,
  parameter int unsigned WR_ROWS   = UNPACK_WR_ROWS,
  parameter int unsigned WR_PORTS  = WR_ROWS,
  parameter int unsigned BUF_BEATS = 6
) (
  input logic clk_i,
  input logic rst_ni,

  // command handshake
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
  output srf_wr_t [WR_PORTS-1:0] srf_wr_o,
  output logic                   srf_step_done_o,
  input  logic                   srf_free_i,
  input  logic                   srf_free_next_i,

  output unpack_evt_t evt_o
);

  localparam int unsigned SLOTS = unpack_slots(WR_ROWS);
  localparam int unsigned FP8_ROWS = unpack_fp8_rows(WR_ROWS);
  localparam int unsigned SCALE_SLOT = SLOTS - FP8_ROWS;
  localparam int unsigned BEAT_ROWS = 1 << unpack_rate_cap(UNIT_B ? ROWS : KDIM, WR_ROWS);
  localparam int unsigned BUF_IDX_W = $clog2(BUF_BEATS);
  localparam int unsigned BUF_CNT_W = $clog2(BUF_BEATS + 1);
  localparam int unsigned DONE_DEPTH = 4;
  localparam int unsigned DONE_IDX_W = $clog2(DONE_DEPTH);
  localparam int unsigned DONE_CNT_W = $clog2(DONE_DEPTH + 1);
  localparam int unsigned ROW_BYTES = 4 * COLS;
  localparam int unsigned BANK_W = SPAD_BANK_W;
  localparam int unsigned PORT_W = $clog2(UNPACK_WR_ROWS);
  localparam logic [PORT_W-1:0] ROW_MASK = PORT_W'(WR_ROWS - 1);
  localparam int unsigned PORT_NUMBER_W = $clog2(WR_PORTS);
  localparam int unsigned INDEX_W = $bits(srf_wr_o[0].index);
  localparam int unsigned UPPER_W = INDEX_W - PORT_NUMBER_W;

  // beat record, declared here because a package type cannot follow WR_ROWS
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

  // only the head reaches the completion record
  // verilator lint_off UNUSEDSIGNAL
  unpack_cmd_t cmd;
  // verilator lint_on UNUSEDSIGNAL

  assign cmd = unpack_cmd_t'(cmd_i);

  // address generator
  logic                                              next_valid;
  logic                                              beat_valid;
  beat_t                                             beat;
  gaddr_t      [         SLOTS-1:0]                  beat_addr;
  logic                                              beat_take;
  beat_t                                             beat_in;

  // scratchpad request
  gaddr_t      [         SLOTS-1:0]                  req_addr_q;
  logic        [         SLOTS-1:0]                  req_pending_q;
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
  logic        [               1:0]                  head_granule_log;
  logic                                              armed_q;
  logic                                              can_write;
  logic                                              pop;
  logic                                              step_end;
  logic        [      WR_PORTS-1:0]                  wr_valid_d;
  logic        [      WR_PORTS-1:0]                  wr_valid_q;
  logic                                              wr_column_q;
  logic        [               2:0]                  wr_slot_q;
  logic        [       UPPER_W-1:0]                  wr_upper_q;
  logic        [        PORT_W-1:0]                  wr_mask_q;
  logic        [        PORT_W-1:0]                  head_mask;
  logic                                              step_done_q;
  logic                                              complete_q;
  logic        [       WR_ROWS-1:0][8*ROW_BYTES-1:0] row_raw;
  logic        [       WR_ROWS-1:0][            7:0] row_scale;
  operand_t    [UNPACK_WR_ROWS-1:0][       COLS-1:0] row_operand;
  unpack_evt_t [UNPACK_WR_ROWS-1:0]                  row_evt;

  // completion queue
  done_t       [    DONE_DEPTH-1:0]                  done_q;
  logic        [    DONE_IDX_W-1:0]                  done_wr_ptr_q;
  logic        [    DONE_IDX_W-1:0]                  done_rd_ptr_q;
  logic        [    DONE_CNT_W-1:0]                  done_count_q;
  logic        [    DONE_CNT_W-1:0]                  done_ready_count_q;
  logic                                              done_pop;

  function automatic logic [BUF_IDX_W-1:0] buf_next(logic [BUF_IDX_W-1:0] idx);
    return (idx == BUF_IDX_W'(BUF_BEATS - 1)) ? '0 : idx + 1'b1;
  endfunction

  assign cmd_ready_o = !next_valid && (done_count_q < DONE_CNT_W'(DONE_DEPTH));

  // row and stride walk
  mxu_unpack_addr #(
    .ROWS   (ROWS),
    .UNIT_B (UNIT_B),
    .WR_ROWS(WR_ROWS),
    .beat_t (beat_t)
  ) u_addr (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .cmd_i       (cmd_i),
    .cmd_start_i (cmd_start_i),
    .next_valid_o(next_valid),
    .beat_valid_o(beat_valid),
    .beat_o      (beat),
    .beat_addr_o (beat_addr),
    .beat_take_i (beat_take)
  );

  // set these constant beat fields again here, because synthesis keeps the generator apart
  // and would otherwise store them in the beat buffer
  always_comb begin
    beat_in               = beat;
    beat_in.need[0]       = 1'b1;
    beat_in.rows[0]       = 1'b1;
    beat_in.scale_slot[0] = '0;
    for (int unsigned d = BEAT_ROWS; d < UNPACK_WR_ROWS; d++) begin
      beat_in.rows[d] = 1'b0;
    end
    if (UNIT_B) begin
      beat_in.transpose = 1'b0;
    end
  end

  // a slot waits while a lower pending slot uses its bank, which only fp8 scale granules can
  // cause
  always_comb begin
    for (int unsigned p = 0; p < SLOTS; p++) begin
      present[p] = req_pending_q[p];
      for (int unsigned q = 0; q < p; q++) begin
        if (req_pending_q[q] && req_addr_q[q][BANK_W-1:0] == req_addr_q[p][BANK_W-1:0]) begin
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

  assign req_left  = req_pending_q & ~granted;
  assign beat_take = beat_valid && (req_left == '0) && (alloc_count_q < BUF_CNT_W'(BUF_BEATS));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_pending_q <= '0;
    end else begin
      req_pending_q <= beat_take ? beat_in.need : req_left;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_take) begin
      req_addr_q <= beat_addr;
    end
  end

  // read data returns in beat order, because a beat is fully granted before the next is
  // presented
  assign got_all   = got_q | slot_rvalid;
  assign fill_done = (slot_rvalid != '0) && (got_all == buf_beat_q[fill_ptr_q].need);

  always_ff @(posedge clk_i) begin
    if (beat_take) begin
      buf_beat_q[alloc_ptr_q] <= beat_in;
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

  // in the cycle of a step_done pulse the free flag still names the region just filled, so
  // the next region's flag is used
  assign head             = buf_beat_q[read_ptr_q];
  assign head_data        = buf_data_q[read_ptr_q];
  assign head_granule_log = granule_log(head.fmt);
  assign can_write        = armed_q || (step_done_q ? srf_free_next_i : srf_free_i);
  assign pop              = (ready_count_q != '0) && can_write;
  assign step_end         = pop && head.step_last && head.release_step;

  // a beat of 2^n rows starts at a multiple of 2^n, so its row i leaves on port i mod
  // WR_PORTS
  if (WR_PORTS > 1) begin : g_head_mask
    always_comb begin
      for (int unsigned b = 0; b < PORT_NUMBER_W; b++) begin
        head_mask[b] = head.rows[1<<b];
      end
      // row bits above the port number select no port
      for (int unsigned b = PORT_NUMBER_W; b < PORT_W; b++) begin
        head_mask[b] = 1'b1;
      end
    end
  end else begin : g_head_mask
    assign head_mask = '1;
  end

  always_comb begin
    for (int unsigned q = 0; q < WR_PORTS; q++) begin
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
      wr_upper_q  <= head.row[INDEX_W-1:PORT_NUMBER_W];
      wr_mask_q   <= head_mask;
    end
  end

  // row data by element width
  always_comb begin
    for (int unsigned d = 0; d < WR_ROWS; d++) begin
      row_raw[d]   = '0;
      row_scale[d] = '0;
      for (int unsigned g = 0; g < 4; g++) begin
        case (head_granule_log)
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

  for (genvar q = 0; q < WR_PORTS; q++) begin : g_port
    localparam logic [PORT_W-1:0] PORT = PORT_W'(q);

    assign srf_wr_o[q].valid  = wr_valid_q[q];
    assign srf_wr_o[q].column = wr_column_q;
    assign srf_wr_o[q].slot   = wr_slot_q;
    if (WR_PORTS > 1) begin : g_index
      assign srf_wr_o[q].index = {wr_upper_q, PORT[PORT_NUMBER_W-1:0]};
    end else begin : g_index
      assign srf_wr_o[q].index = wr_upper_q;
    end
    assign srf_wr_o[q].data = row_operand[PORT&wr_mask_q&ROW_MASK];
  end

  always_comb begin
    evt_o = '0;
    for (int unsigned d = 0; d < UNPACK_WR_ROWS; d++) begin
      evt_o = evt_o | row_evt[d];
    end
  end

  assign srf_step_done_o = step_done_q;

  // in-order completion records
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

  // parameter checks
  if (WR_ROWS == 0 || (WR_ROWS & (WR_ROWS - 1)) != 0 || WR_ROWS > UNPACK_WR_ROWS) begin : g_wr_rows_check
    $error("WR_ROWS must be a power of two no larger than %0d", UNPACK_WR_ROWS);
  end

  if ((WR_PORTS & (WR_PORTS - 1)) != 0 || WR_PORTS < WR_ROWS || WR_PORTS > UNPACK_WR_ROWS)
  begin : g_wr_ports_check
    $error("WR_PORTS must be a power of two from WR_ROWS to %0d", UNPACK_WR_ROWS);
  end

  if (BUF_BEATS < 2) begin : g_buf_beats_check
    $error("the beat buffer needs at least two beats");
  end

`ifndef SYNTHESIS
  // one read per bank in a beat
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
  `MXU_ASSERT(unpacker_beat_fixed, beat_valid |-> (beat_in == beat))
  `MXU_ASSERT(unpacker_start_when_ready, cmd_start_i |-> cmd_ready_o)
  `MXU_ASSERT(unpacker_rvalid_expected,
              (slot_rvalid & ~(buf_beat_q[fill_ptr_q].need & ~got_q)) == '0)
  `MXU_ASSERT(unpacker_rvalid_allocated, (slot_rvalid != '0) |-> (alloc_count_q > ready_count_q))
  `MXU_ASSERT(unpacker_buffer_bound, alloc_count_q <= BUF_CNT_W'(BUF_BEATS))
  `MXU_ASSERT(unpacker_region_stays_free, armed_q |-> srf_free_i)
  `MXU_ASSERT(unpacker_done_stable, done_valid_o && !done_ready_i |=> done_valid_o && $stable
                                    (done_o))
  `MXU_ASSERT(unpacker_done_bound, done_ready_count_q <= done_count_q)
  `MXU_ASSERT_KNOWN(unpacker_ctrl_known, {spad_valid_o, srf_step_done_o, done_valid_o, cmd_ready_o})

  // ungranted granules are presented again
  logic [SLOTS-1:0] held_back;

  assign held_back = present & ~granted;

  `MXU_ASSERT(unpacker_ungranted_held, held_back != '0 |=> ((present & $past(held_back)) == $past
                                       (held_back)) && $stable(req_addr_q))
`endif

endmodule
