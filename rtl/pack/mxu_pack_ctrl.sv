`include "mxu_assert.svh"

module mxu_pack_ctrl
  import mxu_pkg::*;
  import mxu_pack_pkg::*;
#(
  parameter  int unsigned ROWS      = 8,
  localparam int unsigned BEAT_ROWS = PACK_BEAT_ROWS,
  localparam int unsigned LANES     = PACK_LANES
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

  // accumulator read port
  output acc_rd_t acc_rd_o,
  input  logic    acc_gnt_i,
  input  logic    acc_rvalid_i,

  // scale reads
  input logic     [PACK_GRANULES-1:0] spad_rvalid_i,
  // verilator lint_off UNUSEDSIGNAL
  // only the multiplier and shift bits of each scale word are read
  input granule_t [PACK_GRANULES-1:0] spad_rdata_i,
  // verilator lint_on UNUSEDSIGNAL

  // pipeline control
  input  pack_ctrl_en_t                  pipe_en_i,
  input  logic                           last_done_i,
  output pack_ring_sel_t                 ring_sel_o,
  output logic           [BEAT_ROWS-1:0] lane_valid_o,
  output acc_fmt_e                       slot_fmt_o,
  output out_fmt_e                       out_fmt_o,
  output logic                           relu_o,
  output pack_scale_t    [    LANES-1:0] scale_o,
  output logic                           stochastic_o,
  output sr_seed_t                       reseed_o,
  output logic                           stage_valid_o,
  output pack_write_t                    stage_o
);

  localparam int unsigned GRANULES = PACK_GRANULES;
  localparam int unsigned ROW_GRANULES = GRANULES / BEAT_ROWS;
  localparam int unsigned PAIR_ROWS = (ROWS < BEAT_ROWS / 2) ? ROWS : BEAT_ROWS / 2;
  localparam int unsigned SINGLE_ROWS = (ROWS < BEAT_ROWS) ? ROWS : BEAT_ROWS;
  localparam int unsigned ROWS_LOG = $clog2(ROWS);
  localparam logic [2:0] PAIR_ROWS_LOG = 3'($clog2(PAIR_ROWS));
  localparam logic [2:0] SINGLE_ROWS_LOG = 3'($clog2(SINGLE_ROWS));
  localparam int unsigned RING = PACK_RING;
  localparam int unsigned RING_IDX_W = PACK_RING_IDX_W;
  localparam int unsigned RING_CNT_W = $clog2(RING + 1);
  localparam int unsigned JOBS = 4;
  localparam int unsigned JOB_IDX_W = $clog2(JOBS);
  localparam int unsigned JOB_PTR_W = JOB_IDX_W + 1;
  localparam int unsigned JOB_CNT_W = $clog2(JOBS + 1);
  localparam int unsigned SCALE_COLS = 4 * COLS;
  localparam int unsigned COUNT_W = PACK_COUNT_W;

  // command capture
  // verilator lint_off UNUSEDSIGNAL
  // reserved command bits are ignored
  pack_cmd_t                     cmd;
  pack_spec_t                    spec;
  // verilator lint_on UNUSEDSIGNAL
  pack_job_t                     job_in;

  pack_job_t   [       JOBS-1:0] jobs_q;
  done_t       [       JOBS-1:0] done_q;
  logic        [  JOB_PTR_W-1:0] job_wr_ptr_q;
  logic        [  JOB_PTR_W-1:0] reader_ptr_q;
  logic        [  JOB_PTR_W-1:0] beat_ptr_q;
  logic        [  JOB_PTR_W-1:0] done_ptr_q;
  logic        [  JOB_CNT_W-1:0] job_count_q;
  logic        [  JOB_CNT_W-1:0] done_count_q;
  logic                          done_pop;
  logic                          complete;

  // each walker reads only its own fields
  // verilator lint_off UNUSEDSIGNAL
  pack_job_t                     rd_job;
  pack_job_t                     bg_job;
  // verilator lint_on UNUSEDSIGNAL

  // accumulator reader
  logic                          rd_active;
  logic        [    COUNT_W-1:0] rd_m_q;
  logic        [    COUNT_W-1:0] rd_n_q;
  logic        [ACC_BLOCK_W-1:0] rd_row_off_q;
  logic        [ACC_BLOCK_W-1:0] rd_col_off_q;
  logic                          rd_take;

  // ring occupancy
  logic        [ RING_IDX_W-1:0] ring_read_ptr_q;
  logic        [ RING_CNT_W-1:0] ring_alloc_q;
  logic        [ RING_CNT_W-1:0] ring_landed_q;
  logic        [ RING_CNT_W-1:0] ring_consumed;
  logic        [ RING_CNT_W-1:0] ring_free;

  // beat generator
  logic                          bg_active;
  logic        [    COUNT_W-1:0] bg_m_q;
  logic        [    COUNT_W-1:0] bg_n_q;
  logic        [            2:0] bg_beat_q;
  gaddr_t                        bg_mrow_off_q;
  gaddr_t                        bg_beat_off_q;
  logic                          bg_scale_sent_q;
  logic                          bg_pair;
  logic        [ RING_CNT_W-1:0] bg_blocks;
  logic        [            2:0] bg_rows_log;
  logic        [            2:0] bg_beat_last;
  logic                          bg_beat_last_hit;
  logic                          bg_n_last_hit;
  logic                          bg_m_last_hit;
  logic                          bg_first;
  logic                          bg_needs_scale;
  logic                          bg_emit_read;
  logic                          bg_emit_data;
  logic                          bg_valid;
  logic        [            2:0] bg_rows;
  pack_stage_t                   bg_stage;
  pack_scale_t [      LANES-1:0] bg_scale;

  // int8 scales
  pack_scale_t [ SCALE_COLS-1:0] scale_q;
  logic        [   GRANULES-1:0] scale_need_q;
  logic        [   GRANULES-1:0] scale_got_q;
  logic                          scale_loaded_q;

  // first pipeline stage
  logic                          beats_en;
  logic                          stage_en;
  logic                          p0_valid_q;
  logic        [            2:0] p0_rows_q;
  pack_stage_t                   p0_q;
  acc_fmt_e                      p0_slot_fmt_q;
  logic                          p0_relu_q;
  pack_scale_t [      LANES-1:0] p0_scale_q;

  assign cmd  = pack_cmd_t'(cmd_i);
  assign spec = pack_spec_t'(cmd.head.spec);

  always_comb begin
    job_in             = '0;
    job_in.half        = spec.half;
    job_in.slot_fmt    = spec.slot_fmt;
    job_in.out_fmt     = spec.out_fmt;
    job_in.relu        = spec.relu;
    job_in.acc_base    = cmd.acc_base;
    job_in.m_stride    = cmd.m_stride;
    job_in.n_stride    = cmd.n_stride;
    job_in.m_last      = cmd.m_count - COUNT_W'(1'b1);
    job_in.n_last      = cmd.n_count - COUNT_W'(1'b1);
    job_in.spad        = cmd.spad_addr[SPAD_ADDR_W-1:4];
    job_in.row_stride  = cmd.row_stride[SPAD_ADDR_W-1:4];
    job_in.row_stride3 = (cmd.row_stride[SPAD_ADDR_W-1:4] << 1) + cmd.row_stride[SPAD_ADDR_W-1:4];
    job_in.scale       = cmd.scale_addr[SPAD_ADDR_W-1:4];
    job_in.stochastic  = spec.stochastic;
    job_in.reseed      = cmd.reseed;
    job_in.seed        = cmd.seed;
    case (spec.out_fmt)
      OUT_FP32, OUT_INT32:                  job_in.out_log = 2'd2;
      OUT_BF16, OUT_FP16:                   job_in.out_log = 2'd1;
      OUT_FP8_E4M3, OUT_FP8_E5M2, OUT_INT8: job_in.out_log = 2'd0;
      default:                              job_in.out_log = 2'd0;
    endcase
  end

  // command records
  assign cmd_ready_o  = (job_count_q < JOB_CNT_W'(JOBS));
  assign busy_o       = (job_count_q != '0);
  assign done_valid_o = (done_count_q != '0);
  assign done_o       = done_q[done_ptr_q[JOB_IDX_W-1:0]];
  assign done_pop     = done_valid_o && done_ready_i;
  assign complete     = last_done_i;

  always_ff @(posedge clk_i) begin
    if (cmd_start_i) begin
      jobs_q[job_wr_ptr_q[JOB_IDX_W-1:0]] <= job_in;
      done_q[job_wr_ptr_q[JOB_IDX_W-1:0]] <= '{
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
      job_wr_ptr_q <= '0;
      done_ptr_q   <= '0;
      job_count_q  <= '0;
      done_count_q <= '0;
    end else begin
      if (cmd_start_i) begin
        job_wr_ptr_q <= job_wr_ptr_q + 1'b1;
      end
      if (done_pop) begin
        done_ptr_q <= done_ptr_q + 1'b1;
      end
      job_count_q  <= job_count_q + JOB_CNT_W'(cmd_start_i) - JOB_CNT_W'(done_pop);
      done_count_q <= done_count_q + JOB_CNT_W'(complete) - JOB_CNT_W'(done_pop);
    end
  end

  // accumulator reader
  assign rd_job    = jobs_q[reader_ptr_q[JOB_IDX_W-1:0]];
  assign rd_active = (reader_ptr_q != job_wr_ptr_q);
  assign ring_free = RING_CNT_W'(RING) - ring_alloc_q;

  always_comb begin
    acc_rd_o       = '0;
    acc_rd_o.valid = rd_active && (ring_free != '0);
    acc_rd_o.half  = rd_job.half;
    acc_rd_o.block = rd_job.acc_base + rd_row_off_q + rd_col_off_q;
  end

  assign rd_take = acc_rd_o.valid && acc_gnt_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reader_ptr_q <= '0;
      rd_m_q       <= '0;
      rd_n_q       <= '0;
      rd_row_off_q <= '0;
      rd_col_off_q <= '0;
    end else if (rd_take) begin
      if (rd_n_q != rd_job.n_last) begin
        rd_n_q       <= rd_n_q + 1'b1;
        rd_col_off_q <= rd_col_off_q + rd_job.n_stride;
      end else begin
        rd_n_q       <= '0;
        rd_col_off_q <= '0;
        if (rd_m_q != rd_job.m_last) begin
          rd_m_q       <= rd_m_q + 1'b1;
          rd_row_off_q <= rd_row_off_q + rd_job.m_stride;
        end else begin
          rd_m_q       <= '0;
          rd_row_off_q <= '0;
          reader_ptr_q <= reader_ptr_q + 1'b1;
        end
      end
    end
  end

  // beat generator
  assign bg_job = jobs_q[beat_ptr_q[JOB_IDX_W-1:0]];
  assign bg_active = (beat_ptr_q != job_wr_ptr_q);
  assign bg_blocks = bg_pair ? RING_CNT_W'(2'd2) : RING_CNT_W'(1'b1);
  assign bg_pair = (bg_n_q != bg_job.n_last);
  assign bg_rows_log = bg_pair ? PAIR_ROWS_LOG : SINGLE_ROWS_LOG;
  assign bg_beat_last = 3'((ROWS >> bg_rows_log) - 32'd1);
  assign bg_beat_last_hit = (bg_beat_q == bg_beat_last);
  assign bg_n_last_hit = (bg_n_q == bg_job.n_last) || (bg_n_q + 1'b1 == bg_job.n_last);
  assign bg_m_last_hit = (bg_m_q == bg_job.m_last);
  assign bg_first = (bg_m_q == '0) && (bg_n_q == '0) && (bg_beat_q == '0);
  assign bg_needs_scale = (bg_job.out_fmt == OUT_INT8);
  assign bg_emit_read = beats_en && bg_active && bg_needs_scale && !bg_scale_sent_q;
  assign bg_emit_data   = beats_en && bg_active && (!bg_needs_scale || (bg_scale_sent_q && scale_loaded_q))
                        && (ring_landed_q + RING_CNT_W'(acc_rvalid_i) >= bg_blocks);

  always_comb begin
    logic   [1:0] block;
    logic   [1:0] row;
    logic   [1:0] column_block;
    gaddr_t       row_off;
    gaddr_t       col_off;

    bg_stage                 = '0;
    bg_valid                 = bg_emit_read || bg_emit_data;
    bg_rows                  = 3'(bg_pair ? 2 * PAIR_ROWS : SINGLE_ROWS);
    bg_stage.write.out_fmt   = bg_job.out_fmt;
    bg_stage.write.beat.we   = !bg_emit_read;
    bg_stage.write.beat.last = bg_beat_last_hit && bg_n_last_hit && bg_m_last_hit;

    // a reseed rides on the first data beat
    bg_stage.stochastic      = bg_job.stochastic;
    bg_stage.reseed.load     = bg_emit_data && bg_first && bg_job.reseed;
    bg_stage.reseed.seed     = bg_job.seed;

    for (int unsigned br = 0; br < BEAT_ROWS; br++) begin
      block = bg_pair ? 2'(br % 2) : 2'd0;
      row   = bg_pair ? 2'(br >> 1) : 2'(br);
      case (row)
        2'd0:    row_off = '0;
        2'd1:    row_off = bg_job.row_stride;
        2'd2:    row_off = bg_job.row_stride << 1;
        default: row_off = bg_job.row_stride3;
      endcase
      col_off = (GADDR_W'(bg_n_q) + GADDR_W'(block)) << bg_job.out_log;
      for (int unsigned g = 0; g < ROW_GRANULES; g++) begin
        bg_stage.write.beat.addr[br*ROW_GRANULES+g] = bg_job.spad + bg_beat_off_q + row_off + col_off + GADDR_W'(g);
        bg_stage.write.mask[br*ROW_GRANULES+g] = (br < 32'(bg_rows)) && (g < (1 << bg_job.out_log));
      end

      column_block = bg_n_q[1:0] + block;
      for (int unsigned j = 0; j < COLS; j++) begin
        bg_scale[br*COLS+j] = scale_q[32'(column_block[1:0])*COLS+j];
      end
    end

    // scale read beat
    if (bg_emit_read) begin
      bg_rows = '0;
      for (int unsigned p = 0; p < GRANULES; p++) begin
        bg_stage.write.beat.addr[p] = bg_job.scale + GADDR_W'(p);
        bg_stage.write.mask[p]      = (p < 32'(bg_job.n_last + 1'b1) * (COLS / 4));
      end
    end
  end

  assign ring_sel_o = '{read: ring_read_ptr_q, pair: bg_pair, beat: bg_beat_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_ptr_q      <= '0;
      bg_m_q          <= '0;
      bg_n_q          <= '0;
      bg_beat_q       <= '0;
      bg_mrow_off_q   <= '0;
      bg_beat_off_q   <= '0;
      bg_scale_sent_q <= 1'b0;
    end else if (bg_emit_read) begin
      bg_scale_sent_q <= 1'b1;
    end else if (bg_emit_data) begin
      if (!bg_beat_last_hit) begin
        bg_beat_q     <= bg_beat_q + 3'd1;
        bg_beat_off_q <= bg_beat_off_q + (bg_job.row_stride << bg_rows_log);
      end else begin
        bg_beat_q <= '0;
        if (!bg_n_last_hit) begin
          bg_n_q        <= bg_n_q + COUNT_W'(2'd2);
          bg_beat_off_q <= bg_mrow_off_q;
        end else begin
          bg_n_q <= '0;
          if (!bg_m_last_hit) begin
            bg_m_q        <= bg_m_q + 1'b1;
            bg_mrow_off_q <= bg_mrow_off_q + (bg_job.row_stride << ROWS_LOG);
            bg_beat_off_q <= bg_mrow_off_q + (bg_job.row_stride << ROWS_LOG);
          end else begin
            bg_m_q          <= '0;
            bg_mrow_off_q   <= '0;
            bg_beat_off_q   <= '0;
            bg_scale_sent_q <= 1'b0;
            beat_ptr_q      <= beat_ptr_q + 1'b1;
          end
        end
      end
    end
  end

  // ring occupancy
  assign ring_consumed = (bg_emit_data && bg_beat_last_hit) ? bg_blocks : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_read_ptr_q <= '0;
      ring_alloc_q    <= '0;
      ring_landed_q   <= '0;
    end else begin
      ring_read_ptr_q <= ring_read_ptr_q + RING_IDX_W'(ring_consumed);
      ring_alloc_q    <= ring_alloc_q + RING_CNT_W'(rd_take) - ring_consumed;
      ring_landed_q   <= ring_landed_q + RING_CNT_W'(acc_rvalid_i) - ring_consumed;
    end
  end

  // int8 scale words
  always_ff @(posedge clk_i) begin
    for (int unsigned p = 0; p < GRANULES; p++) begin
      if (spad_rvalid_i[p]) begin
        for (int unsigned w = 0; w < 4; w++) begin
          scale_q[4*p+w] <= '{
              multiplier: spad_rdata_i[p][32*w+:16],
              shift: spad_rdata_i[p][32*w+16+:6]
          };
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scale_need_q   <= '0;
      scale_got_q    <= '0;
      scale_loaded_q <= 1'b0;
    end else if (bg_emit_read) begin
      scale_need_q   <= bg_stage.write.mask;
      scale_got_q    <= '0;
      scale_loaded_q <= 1'b0;
    end else begin
      scale_got_q <= scale_got_q | spad_rvalid_i;
      if ((scale_got_q | spad_rvalid_i) == scale_need_q) begin
        scale_loaded_q <= 1'b1;
      end
    end
  end

  // first pipeline stage
  assign beats_en = pipe_en_i.beats;
  assign stage_en = pipe_en_i.stage;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p0_valid_q <= 1'b0;
    end else if (stage_en) begin
      p0_valid_q <= bg_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_en) begin
      p0_q          <= bg_stage;
      p0_rows_q     <= bg_rows;
      p0_slot_fmt_q <= bg_job.slot_fmt;
      p0_relu_q     <= bg_job.relu;
      p0_scale_q    <= bg_scale;
    end
  end

  always_comb begin
    for (int unsigned br = 0; br < BEAT_ROWS; br++) begin
      lane_valid_o[br] = p0_valid_q && p0_q.write.beat.we && (br < 32'(p0_rows_q));
    end
  end

  assign slot_fmt_o    = p0_slot_fmt_q;
  assign out_fmt_o     = p0_q.write.out_fmt;
  assign relu_o        = p0_relu_q;
  assign scale_o       = p0_scale_q;
  assign stochastic_o  = p0_valid_q && p0_q.write.beat.we && p0_q.stochastic;
  assign reseed_o      = '{load: p0_valid_q && p0_q.reseed.load, seed: p0_q.reseed.seed};
  assign stage_valid_o = p0_valid_q;
  assign stage_o       = p0_q.write;

  // handshake checks
  `MXU_ASSERT(pack_start_when_ready, cmd_start_i |-> cmd_ready_o)
  `MXU_ASSERT(pack_done_stable, done_valid_o && !done_ready_i |=> done_valid_o && $stable(done_o))
  `MXU_ASSERT(pack_rd_held, acc_rd_o.valid && !acc_gnt_i |=> acc_rd_o.valid && $stable(acc_rd_o))
  `MXU_ASSERT(pack_done_bound, done_count_q <= job_count_q)
  `MXU_ASSERT(pack_job_ptrs, (job_wr_ptr_q - done_ptr_q) == job_count_q)
  `MXU_ASSERT(pack_reader_ahead, (job_wr_ptr_q - reader_ptr_q) <= (job_wr_ptr_q - beat_ptr_q))
  `MXU_ASSERT(pack_beats_ahead, (job_wr_ptr_q - beat_ptr_q) <= (job_wr_ptr_q - done_ptr_q))
  `MXU_ASSERT(pack_ring_bound, ring_alloc_q <= RING_CNT_W'(RING) && ring_landed_q <= ring_alloc_q)
  `MXU_ASSERT(pack_rvalid_allocated, acc_rvalid_i |-> (ring_alloc_q > ring_landed_q))
  `MXU_ASSERT(
      pack_landing_first_beat,
      acc_rvalid_i && (ring_landed_q == '0 || (bg_pair && ring_landed_q == RING_CNT_W'(1'b1))) |-> bg_beat_q == '0)
  `MXU_ASSERT(pack_scale_reads_only, (spad_rvalid_i & ~scale_need_q) == '0)
  `MXU_ASSERT(pack_int8_columns, bg_active && bg_needs_scale |-> bg_job.n_last < COUNT_W'(3'd4))
  `MXU_ASSERT(pack_ctrl_enable_copies_agree, beats_en == stage_en)
  `MXU_ASSERT(pack_reseed_on_data_beat, p0_valid_q && p0_q.reseed.load |-> p0_q.write.beat.we)
  `MXU_ASSERT(pack_stochastic_float_out, stochastic_o |-> !(out_fmt_o inside {OUT_INT8, OUT_INT32}))
  `MXU_ASSERT_KNOWN(pack_ctrl_outputs_known, {acc_rd_o.valid, done_valid_o, cmd_ready_o, p0_valid_q
                    })

endmodule
