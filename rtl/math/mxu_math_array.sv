`include "mxu_assert.svh"

module mxu_math_array
  import mxu_pkg::*;
  import mxu_math_pkg::*;
#(
  parameter int unsigned ROWS = 8
) (
  input  logic                                       clk_i,
  input  logic                                       rst_ni,
  input  math_issue_t                                issue_i,
  input  operand_t    [          KDIM-1:0][COLS-1:0] a_tile_i,
  input  operand_t    [          ROWS-1:0][COLS-1:0] b_block_i,
  input  operand_t    [          ROWS-1:0][COLS-1:0] a_elementwise_i,
  output acc_rd_t                                    acc_rd_o,
  input  slot_t       [     ROWS*COLS-1:0]           acc_rd_data_i,
  output acc_wr_t                                    acc_wr_o,
  output slot_t       [     ROWS*COLS-1:0]           acc_wr_data_o,
  output logic        [RESULT_COUNT_W-1:0]           ovf_count_o,
  output logic        [RESULT_COUNT_W-1:0]           flush_count_o
);

  localparam int unsigned SLOTS = ROWS * COLS;
  localparam int unsigned COUNT_W = RESULT_COUNT_W;
  localparam int unsigned STAGE_R = 1;
  localparam int unsigned STAGE_RD = ACC_RD_OFFSET;
  localparam int unsigned STAGE_REQ = STAGE_RD - 1;
  localparam int unsigned STAGE_A = STAGE_RD + ACC_RD_LATENCY;
  localparam int unsigned STAGE_W = MATH_LATENCY;
  localparam int unsigned DIST_W = FWD_DIST_W;

  // control pipeline
  logic        [STAGE_W:1] stage_valid_q;
  math_stage_t [STAGE_W:1] stage_q;
  math_stage_t             issue_stage;

  always_comb begin
    issue_stage.op         = issue_i.op;
    issue_stage.opnd_fmt   = issue_i.opnd_fmt;
    issue_stage.acc_fmt    = issue_i.acc_fmt;
    issue_stage.phase      = issue_i.phase;
    issue_stage.clear      = issue_i.clear;
    issue_stage.half       = issue_i.half;
    issue_stage.block      = issue_i.block;
    issue_stage.last       = issue_i.last;
    issue_stage.stochastic = issue_i.stochastic;
    issue_stage.reseed     = issue_i.reseed;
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

  // forwarding is decided a cycle ahead of the read, in one selector per row so that no
  // select drives more than a row
  localparam int unsigned DISTANCES = STAGE_W - STAGE_RD;

  typedef slot_t [COLS-1:0] row_t;
  typedef row_t [ROWS-1:0] rows_t;

  logic  [DISTANCES:1]                ahead_valid;
  logic  [DISTANCES:1][ACC_BLOCK_W:0] ahead_where;
  logic  [   ROWS-1:0]                row_ram_rd;
  logic  [   ROWS-1:0][     COLS-1:0] row_self;
  logic  [   ROWS-1:0][   DIST_W-1:0] row_dist;
  rows_t                              row_ram_data;
  rows_t                              row_result;
  rows_t                              row_dst;
  logic  [ DIST_W-1:0]                dst_dist;

  for (genvar d = 1; d <= DISTANCES; d++) begin : g_ahead
    assign ahead_valid[d] = stage_valid_q[STAGE_REQ+d];
    assign ahead_where[d] = where[STAGE_REQ+d];
  end

  assign row_ram_data = rows_t'(acc_rd_data_i);
  assign row_result   = rows_t'(acc_wr_data_o);

  for (genvar i = 0; i < ROWS; i++) begin : g_fwd
    mxu_fwd_sel #(
      .data_t(row_t),
      .DELAY (STAGE_A - STAGE_REQ),
      .GROUPS(COLS)
    ) u_fwd_sel (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .rd_valid_i   (stage_valid_q[STAGE_REQ]),
      .rd_clear_i   (stage_q[STAGE_REQ].clear),
      .rd_where_i   (where[STAGE_REQ]),
      .ahead_valid_i(ahead_valid),
      .ahead_where_i(ahead_where),
      .ram_rd_o     (row_ram_rd[i]),
      .ram_data_i   (row_ram_data[i]),
      .wr_valid_i   (stage_valid_q[STAGE_W]),
      .wr_data_i    (row_result[i]),
      .self_o       (row_self[i]),
      .dist_o       (row_dist[i]),
      .dst_o        (row_dst[i])
    );
  end

  assign dst_dist = row_dist[0];

  always_comb begin
    acc_rd_o       = '0;
    acc_rd_o.valid = row_ram_rd[0];
    acc_rd_o.half  = stage_q[STAGE_REQ].half;
    acc_rd_o.block = stage_q[STAGE_REQ].block;
  end

  // combiner controls and seeds per row
  combine_ctrl_t [ROWS-1:0] combine_ctrl_q;
  sr_seed_t      [ROWS-1:0] combine_reseed_q;

  for (genvar i = 0; i < ROWS; i++) begin : g_combine_ctrl
    // keep the copies from merging
    (* keep *)
    always_ff @(posedge clk_i) begin
      if (stage_valid_q[STAGE_RD-1]) begin
        combine_ctrl_q[i].op         <= stage_q[STAGE_RD-1].op;
        combine_ctrl_q[i].opnd_fmt   <= stage_q[STAGE_RD-1].opnd_fmt;
        combine_ctrl_q[i].acc_fmt    <= stage_q[STAGE_RD-1].acc_fmt;
        combine_ctrl_q[i].clear      <= stage_q[STAGE_RD-1].clear;
        combine_ctrl_q[i].stochastic <= stage_q[STAGE_RD-1].stochastic;
        combine_reseed_q[i]          <= stage_q[STAGE_RD-1].reseed;
      end
    end

    `MXU_ASSERT(math_combine_ctrl_copy,
                stage_valid_q[STAGE_RD] |-> (combine_ctrl_q[i] == combine_ctrl_t'(
                    {stage_q[STAGE_RD].op, stage_q[STAGE_RD].opnd_fmt, stage_q[STAGE_RD].acc_fmt,
                     stage_q[STAGE_RD].clear, stage_q[STAGE_RD].stochastic}))
                && (combine_reseed_q[i] == stage_q[STAGE_RD].reseed))
  end

  // lane controls per row
  logic       [ROWS-1:0] lane_valid_q;
  lane_ctrl_t [ROWS-1:0] lane_ctrl_q;
  logic       [ROWS-1:0] lane_elementwise_q;

  for (genvar i = 0; i < ROWS; i++) begin : g_lane_ctrl
    // keep the copies from merging
    (* keep *)
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        lane_valid_q[i] <= 1'b0;
      end else begin
        lane_valid_q[i] <= issue_i.valid;
      end
    end

    (* keep *)
    always_ff @(posedge clk_i) begin
      if (issue_i.valid) begin
        lane_ctrl_q[i].op       <= issue_i.op;
        lane_ctrl_q[i].opnd_fmt <= issue_i.opnd_fmt;
        lane_ctrl_q[i].acc_fmt  <= issue_i.acc_fmt;
        lane_ctrl_q[i].phase    <= issue_i.phase;
        lane_elementwise_q[i]   <= (issue_i.op != MOP_MATMUL);
      end
    end

    `MXU_ASSERT(math_lane_valid_copy, lane_valid_q[i] == stage_valid_q[STAGE_R])
    `MXU_ASSERT(math_lane_ctrl_copy,
                lane_valid_q[i] |-> (lane_ctrl_q[i] == lane_ctrl_t'(
                    {stage_q[STAGE_R].op, stage_q[STAGE_R].opnd_fmt, stage_q[STAGE_R].acc_fmt,
                     stage_q[STAGE_R].phase}))
                && (lane_elementwise_q[i] == (stage_q[STAGE_R].op != MOP_MATMUL)))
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
        // element-wise lane 0 reads the element-wise A rows
        if (k == 0) begin : g_first
          assign a0[k] = lane_elementwise_q[i] ? a_elementwise_i[i][j] : a_tile_i[k][j];
          assign b0[k] = lane_elementwise_q[i] ? b_block_i[i][j] : b_block_i[i][k];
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
        .valid_i   (lane_valid_q[i]),
        .op_i      (lane_ctrl_q[i].op),
        .opnd_fmt_i(lane_ctrl_q[i].opnd_fmt),
        .acc_fmt_i (lane_ctrl_q[i].acc_fmt),
        .phase_i   (lane_ctrl_q[i].phase),
        .a_i       (a0),
        .b_i       (b0),
        .valid_o   (lane0_valid[SLOT]),
        .sum_o     (sum0)
      );

      mxu_lane u_lane1 (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .valid_i   (lane_valid_q[i]),
        .op_i      (lane_ctrl_q[i].op),
        .opnd_fmt_i(lane_ctrl_q[i].opnd_fmt),
        .acc_fmt_i (lane_ctrl_q[i].acc_fmt),
        .phase_i   (lane_ctrl_q[i].phase),
        .a_i       (a1),
        .b_i       (b1),
        .valid_o   (lane1_valid[SLOT]),
        .sum_o     (sum1)
      );

      mxu_combine u_combine (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .valid_i   (lane0_valid[SLOT]),
        .ctrl_i    (combine_ctrl_q[i]),
        .key_i     (sr_lane_key(SR_MATH_KEY_STEP, SLOT)),
        .reseed_i  (combine_reseed_q[i]),
        .r0_i      (sum0),
        .r1_i      (sum1),
        .dst_i     (row_dst[i][j]),
        .dst_fwd_i (row_self[i][j]),
        .valid_o   (result_valid[SLOT]),
        .result_o  (acc_wr_data_o[SLOT]),
        .overflow_o(overflow[SLOT]),
        .flush_o   (flush[SLOT])
      );
    end
  end

  // accumulator write request
  always_comb begin
    acc_wr_o       = '0;
    acc_wr_o.valid = stage_valid_q[STAGE_W-1];
    acc_wr_o.half  = stage_q[STAGE_W-1].half;
    acc_wr_o.block = stage_q[STAGE_W-1].block;
    acc_wr_o.last  = stage_q[STAGE_W-1].last;
  end

  // status count adder trees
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

  // the trees span every row, so their sums are registered before they leave the array
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ovf_count_o   <= '0;
      flush_count_o <= '0;
    end else begin
      ovf_count_o   <= stage_valid_q[STAGE_W] ? ovf_tree[LEVELS][0] : '0;
      flush_count_o <= stage_valid_q[STAGE_W] ? flush_tree[LEVELS][0] : '0;
    end
  end

  // build checks
  if (SLOTS >= 2 ** COUNT_W) begin : g_too_many_rows
    $error("the status counts are too narrow for %0d slots", SLOTS);
  end

  if (STAGE_W != STAGE_A + COMBINE_LATENCY - COMBINE_PREP_STAGES) begin : g_bad_stages
    $error("stage A and the write stage disagree with the combiner latency");
  end

  if (DISTANCES != FWD_DISTANCES || STAGE_W != STAGE_A + 2) begin : g_bad_forwarding
    $error("forwarding serves distances 1 to 4, distance 2 from the write stage");
  end

`ifndef SYNTHESIS
  // writes that left the pipeline in the last two cycles, for the forwarding checks
  localparam int unsigned HISTORY = STAGE_A + DISTANCES;

  logic        [HISTORY:STAGE_A+1] source_valid;
  math_stage_t [HISTORY:STAGE_A+1] source;
  logic        [HISTORY:STAGE_W+1] gone_valid_q;
  math_stage_t [HISTORY:STAGE_W+1] gone_q;
  logic                            lanes_in_step;
  logic                            dst_read;
  logic        [      DISTANCES:0] nearest;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gone_valid_q <= '0;
    end else begin
      gone_valid_q[STAGE_W+1] <= stage_valid_q[STAGE_W];
      for (int unsigned s = STAGE_W + 2; s <= HISTORY; s++) begin
        gone_valid_q[s] <= gone_valid_q[s-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    gone_q[STAGE_W+1] <= stage_q[STAGE_W];
    for (int unsigned s = STAGE_W + 2; s <= HISTORY; s++) begin
      gone_q[s] <= gone_q[s-1];
    end
  end

  for (genvar s = STAGE_A + 1; s <= HISTORY; s++) begin : g_source
    if (s <= STAGE_W) begin : g_pipe
      assign source_valid[s] = stage_valid_q[s];
      assign source[s]       = stage_q[s];
    end else begin : g_gone
      assign source_valid[s] = gone_valid_q[s];
      assign source[s]       = gone_q[s];
    end
  end

  assign dst_read = stage_valid_q[STAGE_A] && !stage_q[STAGE_A].clear;

  // expected source of the dst at stage A, worked out from the instructions alone
  always_comb begin
    logic found;
    found   = 1'b0;
    nearest = '0;
    for (int unsigned d = 1; d <= DISTANCES; d++) begin
      if (!found && source_valid[STAGE_A+d] && (source[STAGE_A+d].half == stage_q[STAGE_A].half)
          && (source[STAGE_A+d].block == stage_q[STAGE_A].block)) begin
        nearest[d] = dst_read;
        found      = 1'b1;
      end
    end
    nearest[0] = dst_read && !found;
  end

  assign lanes_in_step = (lane0_valid == lane1_valid)
                      && (lane0_valid == {SLOTS{stage_valid_q[STAGE_RD]}});
`endif

  `MXU_ASSERT_KNOWN(array_issue_known, issue_i.valid)
  `MXU_ASSERT(array_issue_fields_known, issue_i.valid |-> !$isunknown(issue_i))
  `MXU_ASSERT(array_stochastic_16,
              issue_i.valid && issue_i.stochastic |-> (issue_i.acc_fmt inside {ACC_BF16, ACC_FP16}))
  `MXU_ASSERT(array_lanes_in_step, lanes_in_step)
  `MXU_ASSERT(array_results_in_step, result_valid == {SLOTS{stage_valid_q[STAGE_W]}})

  // dst source checks
  `MXU_ASSERT(array_dst_newest, nearest == (DISTANCES + 1)'(dst_read) << dst_dist)
  `MXU_ASSERT(array_self_distance, row_self[0][0] == (dst_dist == DIST_W'(1'b1)))
  `MXU_ASSERT(array_self_same_format,
              row_self[0][0] |-> (source[STAGE_A+1].acc_fmt == stage_q[STAGE_A].acc_fmt))
  `MXU_ASSERT(array_rows_agree_read, row_ram_rd == {ROWS{row_ram_rd[0]}})
  `MXU_ASSERT(array_rows_agree_self, {row_self} == {SLOTS{row_self[0][0]}})
  `MXU_ASSERT(array_rows_agree_distance, {row_dist} == {ROWS{dst_dist}})

  // in-flight writes are forwarded
  for (genvar d = 1; d <= DISTANCES; d++) begin : g_read_check
    `MXU_ASSERT(
        array_read_not_stale,
        acc_rd_o.valid |-> !stage_valid_q[STAGE_REQ+d] || (where[STAGE_REQ+d] != where[STAGE_REQ]))
  end

endmodule
