`include "mxu_assert.svh"

module mxu_spad_arb
  import mxu_pkg::*;
(
  input  logic                       clk_i,
  input  logic                       rst_ni,
  input  logic [SPAD_REQUESTERS-1:0] req_i,
  output logic [SPAD_REQUESTERS-1:0] gnt_o
);

  localparam int unsigned REQ_IDX_W = $clog2(SPAD_REQUESTERS);

  logic [REQ_IDX_W-1:0] priority_d, priority_q;
  logic [REQ_IDX_W-1:0] winner;
  logic                 found;

  // round-robin pick
  always_comb begin
    gnt_o  = '0;
    winner = priority_q;
    found  = 1'b0;
    for (int unsigned k = 0; k < SPAD_REQUESTERS; k++) begin
      logic [REQ_IDX_W-1:0] idx;
      idx = priority_q + REQ_IDX_W'(k);
      if (!found && req_i[idx]) begin
        found      = 1'b1;
        winner     = idx;
        gnt_o[idx] = 1'b1;
      end
    end
  end

  assign priority_d = found ? winner + REQ_IDX_W'(1'b1) : priority_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      priority_q <= '0;
    end else begin
      priority_q <= priority_d;
    end
  end

`ifndef SYNTHESIS
  // consecutive cycles each requester has waited, for the fairness bound
  logic [SPAD_REQUESTERS-1:0][REQ_IDX_W-1:0] wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else begin
      for (int unsigned r = 0; r < SPAD_REQUESTERS; r++) begin
        if (req_i[r] && !gnt_o[r]) begin
          wait_q[r] <= wait_q[r] + REQ_IDX_W'(1'b1);
        end else begin
          wait_q[r] <= '0;
        end
      end
    end
  end

  for (genvar r = 0; r < SPAD_REQUESTERS; r++) begin : g_fair
    `MXU_ASSERT(spad_arb_fair,
                (req_i[r] && (wait_q[r] == REQ_IDX_W'(SPAD_REQUESTERS - 1))) |-> gnt_o[r])
  end

  // requester w refused in every cycle since requester r was last granted
  logic [SPAD_REQUESTERS-1:0][SPAD_REQUESTERS-1:0] passed_over_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      passed_over_q <= '0;
    end else begin
      for (int unsigned r = 0; r < SPAD_REQUESTERS; r++) begin
        for (int unsigned w = 0; w < SPAD_REQUESTERS; w++) begin
          passed_over_q[r][w] <= req_i[w] && !gnt_o[w] && (gnt_o[r] || passed_over_q[r][w]);
        end
      end
    end
  end

  // no second grant to r while w still asks
  for (genvar r = 0; r < SPAD_REQUESTERS; r++) begin : g_order
    for (genvar w = 0; w < SPAD_REQUESTERS; w++) begin : g_other
      if (w != r) begin : g_check
        `MXU_ASSERT(spad_arb_round_robin, (passed_over_q[r][w] && req_i[w]) |-> !gnt_o[r])
      end
    end
  end
`endif

endmodule
