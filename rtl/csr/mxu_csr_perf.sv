`include "mxu_assert.svh"

module mxu_csr_perf #(
  parameter int unsigned COUNTERS = 14,
  parameter int unsigned INC_W = 6,
  parameter int unsigned COUNT_W = 32
) (
  input  logic                             clk_i,
  input  logic                             rst_ni,
  input  logic                             clear_i,
  input  logic [COUNTERS-1:0][  INC_W-1:0] inc_i,
  output logic [COUNTERS-1:0][COUNT_W-1:0] count_o
);

  logic [COUNTERS-1:0][COUNT_W-1:0] count_q;

  // a clear keeps the events of its own cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      for (int unsigned n = 0; n < COUNTERS; n++) begin
        if (clear_i) begin
          count_q[n] <= COUNT_W'(inc_i[n]);
        end else begin
          count_q[n] <= count_q[n] + COUNT_W'(inc_i[n]);
        end
      end
    end
  end

  assign count_o = count_q;

`ifndef SYNTHESIS
  // disable iff reads rst_ni as a synchronous signal in the lint model only
  // verilator lint_off SYNCASYNCNET
  `MXU_ASSERT_KNOWN(csr_perf_clear_known, clear_i)
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
