`include "mxu_assert.svh"

module mxu_math_array
  import mxu_pkg::*;
  import mxu_math_pkg::*;
#(
  parameter int unsigned ROWS = 8
) (
  input  logic                                  clk_i,
  // verilator lint_off SYNCASYNCNET
  // the reset also disables the concurrent assertions, which counts as a synchronous use
  input  logic                                  rst_ni,
  // verilator lint_on SYNCASYNCNET
  input  math_issue_t                           issue_i,
  input  operand_t    [     KDIM-1:0][COLS-1:0] a_tile_i,
  input  operand_t    [     ROWS-1:0][COLS-1:0] b_block_i,
  input  operand_t    [     ROWS-1:0][COLS-1:0] a_elw_i,
  output acc_rd_t                               acc_rd_o,
  input  slot_t       [ROWS*COLS-1:0]           acc_rd_data_i,
  output acc_wr_t                               acc_wr_o,
  output slot_t       [ROWS*COLS-1:0]           acc_wr_data_o,
  output logic        [          7:0]           ovf_count_o,
  output logic        [          7:0]           flush_count_o
);

  localparam int unsigned SLOTS = ROWS * COLS;
  localparam int unsigned COUNT_W = 8;
  localparam int unsigned STAGE_R = 1;
  localparam int unsigned STAGE_RD = ACC_RD_OFFSET;
  localparam int unsigned STAGE_A = STAGE_RD + ACC_RD_LATENCY;
  localparam int unsigned STAGE_F = STAGE_A + 1;
  localparam int unsigned STAGE_W = MATH_LATENCY;
  localparam int unsigned DIST_W = 3;

  // control pipeline, stage s holds the instruction issued s cycles ago
  logic        [STAGE_W:1] stage_valid_q;
  math_stage_t [STAGE_W:1] stage_q;
  math_stage_t             issue_stage;

  always_comb begin
    issue_stage.op       = issue_i.op;
    issue_stage.opnd_fmt = issue_i.opnd_fmt;
    issue_stage.acc_fmt  = issue_i.acc_fmt;
    issue_stage.phase    = issue_i.phase;
    issue_stage.clear    = issue_i.clear;
    issue_stage.half     = issue_i.half;
    issue_stage.block    = issue_i.block;
    issue_stage.last     = issue_i.last;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= '0;
    end else begin
      stage_valid_q <= {stage_valid_q[STAGE_W-1:1], issue_i.valid};
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_i.valid) begin
      stage_q[1] <= issue_stage;
    end
    for (int unsigned s = 2; s <= STAGE_W; s++) begin
      if (stage_valid_q[s-1]) begin
        stage_q[s] <= stage_q[s-1];
      end
    end
  end

  // accumulator block of each stage
  logic [STAGE_W:1][ACC_BLOCK_W:0] where;

  for (genvar st = 1; st <= STAGE_W; st++) begin : g_where
    assign where[st] = {stage_q[st].half, stage_q[st].block};
  end

  // forwarding, decided when the read is due, from the nearest write in flight to the
  // same block: distance 1 from each combiner's own stage A result, 2 from the write
  // register, 3 and 4 from the two blocks written before it; a forwarded instruction
  // does not read the accumulator
  typedef enum logic [1:0] {
    DST_READ    = 2'd0,
    DST_WRITE   = 2'd1,
    DST_WRITTEN = 2'd2,
    DST_OLDER   = 2'd3
  } dst_src_e;

  logic     [4:1] in_flight;
  logic           fwd_self_rd;
  dst_src_e       dst_src_rd;

  for (genvar d = 1; d <= 4; d++) begin : g_distance
    assign in_flight[d] = stage_valid_q[STAGE_RD] && !stage_q[STAGE_RD].clear
                       && stage_valid_q[STAGE_RD+d] && (where[STAGE_RD+d] == where[STAGE_RD]);
  end

  assign fwd_self_rd = in_flight[1];

  // a Dst from the combiner's own result bypasses the slot select
  always_comb begin
    if (in_flight[1]) begin
      dst_src_rd = DST_READ;
    end else if (in_flight[2]) begin
      dst_src_rd = DST_WRITE;
    end else if (in_flight[3]) begin
      dst_src_rd = DST_WRITTEN;
    end else if (in_flight[4]) begin
      dst_src_rd = DST_OLDER;
    end else begin
      dst_src_rd = DST_READ;
    end
  end

  always_comb begin
    acc_rd_o       = '0;
    acc_rd_o.valid = stage_valid_q[STAGE_RD] && !stage_q[STAGE_RD].clear && (in_flight == '0);
    acc_rd_o.half  = stage_q[STAGE_RD].half;
    acc_rd_o.block = stage_q[STAGE_RD].block;
  end

  logic     [STAGE_A:STAGE_RD+1] fwd_self_q;
  dst_src_e [STAGE_A:STAGE_RD+1] dst_src_q;
  logic                          fwd_self;
  dst_src_e                      dst_src;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fwd_self_q <= '0;
      for (int unsigned s = STAGE_RD + 1; s <= STAGE_A; s++) begin
        dst_src_q[s] <= DST_READ;
      end
    end else begin
      fwd_self_q            <= {fwd_self_q[STAGE_A-1:STAGE_RD+1], fwd_self_rd};
      dst_src_q[STAGE_RD+1] <= dst_src_rd;
      for (int unsigned s = STAGE_RD + 2; s <= STAGE_A; s++) begin
        dst_src_q[s] <= dst_src_q[s-1];
      end
    end
  end

  assign fwd_self = fwd_self_q[STAGE_A];
  assign dst_src  = dst_src_q[STAGE_A];

  // dst source at stage A, 0 for the RAM; read by the testbench probes only
  // verilator lint_off UNUSEDSIGNAL
  logic              dst_read;
  logic [DIST_W-1:0] dst_dist;
  // verilator lint_on UNUSEDSIGNAL

  assign dst_read = stage_valid_q[STAGE_A] && !stage_q[STAGE_A].clear;

  always_comb begin
    if (fwd_self) begin
      dst_dist = DIST_W'(1);
    end else begin
      case (dst_src)
        DST_WRITE:   dst_dist = DIST_W'(2);
        DST_WRITTEN: dst_dist = DIST_W'(3);
        DST_OLDER:   dst_dist = DIST_W'(4);
        DST_READ:    dst_dist = '0;
        default:     dst_dist = '0;
      endcase
    end
  end

  // the two blocks written before the one in the write register
  logic              written_valid_q;
  slot_t [SLOTS-1:0] written_q;
  slot_t [SLOTS-1:0] older_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_valid_q <= 1'b0;
    end else begin
      written_valid_q <= stage_valid_q[STAGE_W];
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_valid_q[STAGE_W]) begin
      written_q <= acc_wr_data_o;
    end
    if (written_valid_q) begin
      older_q <= written_q;
    end
  end

  // element-wise lane r0 reads the element-wise A rows and the B block at (i, j)
  logic is_elw;

  assign is_elw = (stage_q[STAGE_R].op != MOP_MATMUL);

  // lanes hand their sums to the combiners at the read stage
  combine_ctrl_t combine_ctrl;

  always_comb begin
    combine_ctrl.op       = stage_q[STAGE_RD].op;
    combine_ctrl.opnd_fmt = stage_q[STAGE_RD].opnd_fmt;
    combine_ctrl.acc_fmt  = stage_q[STAGE_RD].acc_fmt;
    combine_ctrl.clear    = stage_q[STAGE_RD].clear;
  end

  logic [SLOTS-1:0] lane0_valid;
  logic [SLOTS-1:0] lane1_valid;
  logic [SLOTS-1:0] result_valid;
  logic [SLOTS-1:0] overflow;
  logic [SLOTS-1:0] flush;

  for (genvar i = 0; i < ROWS; i++) begin : g_row
    for (genvar j = 0; j < COLS; j++) begin : g_col
      localparam int unsigned SLOT = i * COLS + j;

      operand_t [LANE_PRODUCTS-1:0] a0;
      operand_t [LANE_PRODUCTS-1:0] b0;
      operand_t [LANE_PRODUCTS-1:0] a1;
      operand_t [LANE_PRODUCTS-1:0] b1;

      for (genvar k = 0; k < LANE_PRODUCTS; k++) begin : g_k
        if (k == 0) begin : g_first
          assign a0[k] = is_elw ? a_elw_i[i][j] : a_tile_i[k][j];
          assign b0[k] = is_elw ? b_block_i[i][j] : b_block_i[i][k];
        end else begin : g_rest
          assign a0[k] = a_tile_i[k][j];
          assign b0[k] = b_block_i[i][k];
        end
        assign a1[k] = a_tile_i[LANE_PRODUCTS+k][j];
        assign b1[k] = b_block_i[i][LANE_PRODUCTS+k];
      end

      lane_sum_t sum0;
      lane_sum_t sum1;

      mxu_lane u_lane0 (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .valid_i   (stage_valid_q[STAGE_R]),
        .op_i      (stage_q[STAGE_R].op),
        .opnd_fmt_i(stage_q[STAGE_R].opnd_fmt),
        .acc_fmt_i (stage_q[STAGE_R].acc_fmt),
        .phase_i   (stage_q[STAGE_R].phase),
        .a_i       (a0),
        .b_i       (b0),
        .valid_o   (lane0_valid[SLOT]),
        .sum_o     (sum0)
      );

      mxu_lane u_lane1 (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .valid_i   (stage_valid_q[STAGE_R]),
        .op_i      (stage_q[STAGE_R].op),
        .opnd_fmt_i(stage_q[STAGE_R].opnd_fmt),
        .acc_fmt_i (stage_q[STAGE_R].acc_fmt),
        .phase_i   (stage_q[STAGE_R].phase),
        .a_i       (a1),
        .b_i       (b1),
        .valid_o   (lane1_valid[SLOT]),
        .sum_o     (sum1)
      );

      slot_t dst;

      always_comb begin
        case (dst_src)
          DST_READ:    dst = acc_rd_data_i[SLOT];
          DST_WRITE:   dst = acc_wr_data_o[SLOT];
          DST_WRITTEN: dst = written_q[SLOT];
          DST_OLDER:   dst = older_q[SLOT];
          default:     dst = acc_rd_data_i[SLOT];
        endcase
      end

      mxu_combine u_combine (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .valid_i   (lane0_valid[SLOT]),
        .ctrl_i    (combine_ctrl),
        .r0_i      (sum0),
        .r1_i      (sum1),
        .dst_i     (dst),
        .dst_fwd_i (fwd_self),
        .valid_o   (result_valid[SLOT]),
        .result_o  (acc_wr_data_o[SLOT]),
        .overflow_o(overflow[SLOT]),
        .flush_o   (flush[SLOT])
      );
    end
  end

  // accumulator write at stage W
  always_comb begin
    acc_wr_o         = '0;
    acc_wr_o.valid   = stage_valid_q[STAGE_W];
    acc_wr_o.half    = stage_q[STAGE_W].half;
    acc_wr_o.block   = stage_q[STAGE_W].block;
    acc_wr_o.acc_fmt = stage_q[STAGE_W].acc_fmt;
    acc_wr_o.last    = stage_q[STAGE_W].last;
  end

  // status counts, as adder trees over the result flags
  localparam int unsigned LEVELS = unsigned'($clog2(SLOTS));
  localparam int unsigned LEAVES = 2 ** LEVELS;

  logic [LEVELS:0][LEAVES-1:0][COUNT_W-1:0] ovf_tree;
  logic [LEVELS:0][LEAVES-1:0][COUNT_W-1:0] flush_tree;

  for (genvar n = 0; n < LEAVES; n++) begin : g_leaf
    if (n < SLOTS) begin : g_used
      assign ovf_tree[0][n]   = COUNT_W'(overflow[n]);
      assign flush_tree[0][n] = COUNT_W'(flush[n]);
    end else begin : g_pad
      assign ovf_tree[0][n]   = '0;
      assign flush_tree[0][n] = '0;
    end
  end

  for (genvar l = 1; l <= LEVELS; l++) begin : g_level
    for (genvar n = 0; n < LEAVES; n++) begin : g_node
      if (n < (LEAVES >> l)) begin : g_sum
        assign ovf_tree[l][n]   = ovf_tree[l-1][2*n] + ovf_tree[l-1][2*n+1];
        assign flush_tree[l][n] = flush_tree[l-1][2*n] + flush_tree[l-1][2*n+1];
      end else begin : g_unused
        assign ovf_tree[l][n]   = '0;
        assign flush_tree[l][n] = '0;
      end
    end
  end

  assign ovf_count_o   = stage_valid_q[STAGE_W] ? ovf_tree[LEVELS][0] : '0;
  assign flush_count_o = stage_valid_q[STAGE_W] ? flush_tree[LEVELS][0] : '0;

  // checks
  if (SLOTS > 255) begin : g_too_many_rows
    $error("status counts are 8 bits wide, so ROWS must be at most 15");
  end

  if (STAGE_W != STAGE_A + COMBINE_LATENCY - COMBINE_PREP_STAGES) begin : g_bad_stages
    $error("stage A and the write stage disagree with the combiner latency");
  end

`ifndef SYNTHESIS
  logic                 lanes_in_step;
  logic                 self_in_step;
  logic                 write_in_step;
  logic [ACC_BLOCK_W:0] written_where;
  logic [ACC_BLOCK_W:0] older_where;
  logic                 older_valid;

  assign lanes_in_step = (lane0_valid == lane1_valid)
                      && (lane0_valid == {SLOTS{stage_valid_q[STAGE_RD]}});
  assign self_in_step  = stage_valid_q[STAGE_F] && (where[STAGE_F] == where[STAGE_A])
                      && (stage_q[STAGE_F].acc_fmt == stage_q[STAGE_A].acc_fmt);
  assign write_in_step = stage_valid_q[STAGE_W] && (where[STAGE_W] == where[STAGE_A]);

  always_ff @(posedge clk_i) begin
    written_where <= where[STAGE_W];
    older_where   <= written_where;
    older_valid   <= written_valid_q;
  end
`endif

  `MXU_ASSERT_KNOWN(array_issue_known, issue_i.valid)
  `MXU_ASSERT(array_issue_fields_known, issue_i.valid |-> !$isunknown(issue_i))
  `MXU_ASSERT(array_lanes_in_step, lanes_in_step)
  `MXU_ASSERT(array_results_in_step, result_valid == {SLOTS{stage_valid_q[STAGE_W]}})
  `MXU_ASSERT(array_self_in_step, fwd_self |-> self_in_step)
  `MXU_ASSERT(array_self_one_source, fwd_self |-> (dst_src == DST_READ))
  `MXU_ASSERT(array_write_in_step, (dst_src == DST_WRITE) |-> write_in_step)
  `MXU_ASSERT(array_written_in_step,
              (dst_src == DST_WRITTEN) |-> written_valid_q && (written_where == where[STAGE_A]))
  `MXU_ASSERT(array_older_in_step,
              (dst_src == DST_OLDER) |-> older_valid && (older_where == where[STAGE_A]))

  // every write still in flight at the read is forwarded instead
  for (genvar d = 1; d <= STAGE_W - STAGE_RD; d++) begin : g_read_check
    `MXU_ASSERT(
        array_read_not_stale,
        acc_rd_o.valid |-> !stage_valid_q[STAGE_RD+d] || (where[STAGE_RD+d] != where[STAGE_RD]))
  end

endmodule
