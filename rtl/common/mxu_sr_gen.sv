`include "mxu_assert.svh"

module mxu_sr_gen
  import mxu_pkg::*;
(
  input  logic      clk_i,
  input  logic      rst_ni,
  input  sr_state_t key_i,
  input  sr_seed_t  reseed_i,
  input  logic      step_i,
  output sr_rand_t  rand_o
);

  // the register holds the state XOR the lane constant, so that a reset to zero is the
  // seeding with seed 0 while the constant stays a port of a module synthesized once
  sr_state_t masked_q;
  sr_state_t masked_d;
  sr_state_t state;
  sr_state_t start;
  sr_state_t seeded_masked;

  assign state         = masked_q ^ key_i;

  // a seed equal to the constant would give the state 0, which is replaced by the constant
  assign seeded_masked = (reseed_i.seed == key_i) ? '0 : reseed_i.seed;
  assign start         = reseed_i.load ? (seeded_masked ^ key_i) : state;

  always_comb begin
    masked_d = masked_q;
    if (step_i) begin
      masked_d = sr_xorshift(start) ^ key_i;
    end else if (reseed_i.load) begin
      masked_d = seeded_masked;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      masked_q <= '0;
    end else begin
      masked_q <= masked_d;
    end
  end

  assign rand_o = state[SR_STATE_W-1:SR_STATE_W-SR_RAND_W];

  `MXU_ASSERT(sr_gen_state_nonzero, state != '0)
  `MXU_ASSERT_KNOWN(sr_gen_step_known, step_i)
  `MXU_ASSERT_KNOWN(sr_gen_load_known, reseed_i.load)

endmodule
