`include "mxu_assert.svh"

module mxu_rst_sync #(
  parameter int unsigned STAGES = 2
) (
  input  logic clk_i,
  input  logic rst_ni,
  output logic rst_no
);

  if (STAGES < 2) begin : g_bad_stages
    $error("mxu_rst_sync: STAGES must be 2 or more");
  end

  // reset synchronizer
  logic [STAGES-1:0] sync_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[STAGES-2:0], 1'b1};
    end
  end

  assign rst_no = sync_q[STAGES-1];

  `MXU_ASSERT_KNOWN(rst_sync_out_known, rst_no)
  `MXU_ASSERT(rst_sync_release_late, rst_no |-> $past(rst_ni, STAGES))

endmodule
