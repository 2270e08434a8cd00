`include "mxu_assert.svh"

module mxu_combine_miter
  import mxu_pkg::*;
  import mxu_math_pkg::*;
(
  input logic                         clk_i,
  input logic                         rst_ni,
  input logic                         valid_i,
  input math_op_e                     op_i,
  input logic     [      PHASE_W-1:0] phase_i,
  input logic                         clear_i,
  input operand_t [LANE_PRODUCTS-1:0] a0_i,
  input operand_t [LANE_PRODUCTS-1:0] b0_i,
  input operand_t [LANE_PRODUCTS-1:0] a1_i,
  input operand_t [LANE_PRODUCTS-1:0] b1_i,
  input slot_t                        dst_i,
  input logic                         dst_fwd_i
);

  localparam int unsigned STAGE_A = LANE_LATENCY + COMBINE_PREP_STAGES;

  // reset in the first cycle only
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !init_q);
  end

  // fp16 operands into an fp16 accumulator, the only format whose clamp the fault moves
  always_comb begin
    for (int unsigned k = 0; k < LANE_PRODUCTS; k++) begin
      assume (a0_i[k].exp < 8'd32);
      assume (b0_i[k].exp < 8'd32);
      assume (a1_i[k].exp < 8'd32);
      assume (b1_i[k].exp < 8'd32);
    end
  end

  // lanes, shared by both combiners
  lane_sum_t r0;
  lane_sum_t r1;
  logic      lane_valid;
  logic      lane1_valid;

  mxu_lane u_lane0 (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .valid_i   (valid_i),
    .op_i      (op_i),
    .opnd_fmt_i(OPND_FP16),
    .acc_fmt_i (ACC_FP16),
    .phase_i   (phase_i),
    .a_i       (a0_i),
    .b_i       (b0_i),
    .valid_o   (lane_valid),
    .sum_o     (r0)
  );

  mxu_lane u_lane1 (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .valid_i   (valid_i),
    .op_i      (op_i),
    .opnd_fmt_i(OPND_FP16),
    .acc_fmt_i (ACC_FP16),
    .phase_i   (phase_i),
    .a_i       (a1_i),
    .b_i       (b1_i),
    .valid_o   (lane1_valid),
    .sum_o     (r1)
  );

  // control of each instruction, in step with the lanes
  logic          [   STAGE_A+1:1] valid_q;
  combine_ctrl_t [LANE_LATENCY:1] ctrl_q;
  combine_ctrl_t                  issue_ctrl;

  always_comb begin
    issue_ctrl          = '0;
    issue_ctrl.op       = op_i;
    issue_ctrl.opnd_fmt = OPND_FP16;
    issue_ctrl.acc_fmt  = ACC_FP16;
    issue_ctrl.clear    = clear_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGE_A:1], valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    ctrl_q <= {ctrl_q[LANE_LATENCY-1:1], issue_ctrl};
  end

  // the array forwards a Dst only from the instruction one stage ahead, and the Dst it
  // reads from the accumulator is an fp16 slot
  always_comb begin
    if (dst_fwd_i) begin
      assume (valid_q[STAGE_A] && valid_q[STAGE_A+1]);
    end
    assume (dst_i[15:0] == '0);
  end

  // original and faulty combiner on the same inputs
  logic  gold_valid;
  slot_t gold_result;
  logic  gold_overflow;
  logic  gold_flush;
  logic  gate_valid;
  slot_t gate_result;
  logic  gate_overflow;
  logic  gate_flush;

  mxu_combine u_gold (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .valid_i   (lane_valid),
    .ctrl_i    (ctrl_q[LANE_LATENCY]),
    .r0_i      (r0),
    .r1_i      (r1),
    .dst_i     (dst_i),
    .dst_fwd_i (dst_fwd_i),
    .valid_o   (gold_valid),
    .result_o  (gold_result),
    .overflow_o(gold_overflow),
    .flush_o   (gold_flush)
  );

  mxu_combine_mutant u_gate (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .valid_i   (lane_valid),
    .ctrl_i    (ctrl_q[LANE_LATENCY]),
    .r0_i      (r0),
    .r1_i      (r1),
    .dst_i     (dst_i),
    .dst_fwd_i (dst_fwd_i),
    .valid_o   (gate_valid),
    .result_o  (gate_result),
    .overflow_o(gate_overflow),
    .flush_o   (gate_flush)
  );

  always_comb begin
    if (rst_ni) begin
      assert (gold_valid == gate_valid);
      if (gold_valid) begin
        assert (gold_result == gate_result);
        assert (gold_overflow == gate_overflow);
        assert (gold_flush == gate_flush);
      end
    end
  end

endmodule
