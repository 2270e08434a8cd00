`include "mxu_assert.svh"

module mxu_combine
  import mxu_pkg::*;
  import mxu_math_pkg::*;
(
  input  logic          clk_i,
  input  logic          rst_ni,
  input  logic          valid_i,
  input  combine_ctrl_t ctrl_i,
  input  sr_state_t     key_i,
  input  sr_seed_t      reseed_i,
  input  lane_sum_t     r0_i,
  input  lane_sum_t     r1_i,
  input  slot_t         dst_i,
  input  logic          dst_fwd_i,
  output logic          valid_o,
  output slot_t         result_o,
  output logic          overflow_o,
  output logic          flush_o
);

  // stochastic rounding generator, stepped as an instruction enters
  sr_seed_t reseed;
  sr_rand_t random;

  always_comb begin
    reseed      = reseed_i;
    reseed.load = valid_i && reseed_i.load;
  end

  mxu_sr_gen u_sr_gen (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .key_i   (key_i),
    .reseed_i(reseed),
    .step_i  (valid_i && ctrl_i.stochastic),
    .rand_o  (random)
  );

  // P stages
  logic  prep_valid;
  prep_t prep;

  mxu_combine_align u_align (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .valid_i (valid_i),
    .ctrl_i  (ctrl_i),
    .r0_i    (r0_i),
    .r1_i    (r1_i),
    .random_i(random),
    .valid_o (prep_valid),
    .prep_o  (prep)
  );

  // stage A
  logic   accum_valid;
  accum_t accum;

  mxu_combine_accum u_accum (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .valid_i  (prep_valid),
    .prep_i   (prep),
    .dst_i    (dst_i),
    .dst_fwd_i(dst_fwd_i),
    .valid_o  (accum_valid),
    .accum_o  (accum)
  );

  // stage F
  mxu_combine_round u_round (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .valid_i   (accum_valid),
    .accum_i   (accum),
    .valid_o   (valid_o),
    .result_o  (result_o),
    .overflow_o(overflow_o),
    .flush_o   (flush_o)
  );

  // forwarded Dst check
`ifndef SYNTHESIS
  logic  fwd_float;
  logic  fwd_int;
  slot_t fwd_slot;

  assign fwd_float = prep_valid && dst_fwd_i && !prep.ctrl.clear
                  && (prep.ctrl.acc_fmt != ACC_INT32);
  assign fwd_int = prep_valid && dst_fwd_i && (prep.ctrl.acc_fmt == ACC_INT32);
  assign fwd_slot = u_accum.fwd_dst_slot;
`endif

  `MXU_ASSERT(combine_fwd_is_slot, fwd_float |=> (result_o == $past(fwd_slot)))
  `MXU_ASSERT(combine_fwd_int_is_slot, fwd_int |=> (result_o == $past(accum.value)))
  `MXU_ASSERT(combine_fwd_only_in_a, dst_fwd_i |-> prep_valid)
  `MXU_ASSERT(combine_stochastic_16,
              valid_i && ctrl_i.stochastic |-> (ctrl_i.acc_fmt inside {ACC_BF16, ACC_FP16}))

endmodule
