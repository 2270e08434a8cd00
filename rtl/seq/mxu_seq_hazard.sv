`include "mxu_assert.svh"

module mxu_seq_hazard
  import mxu_pkg::*;
#(
  parameter int unsigned COUNT_W = 5
) (
  input logic clk_i,
  input logic rst_ni,

  // a write enters the pipeline
  input logic                       issue_i,
  input logic                       issue_half_i,
  input logic     [ACC_BLOCK_W-1:0] issue_block_i,
  input acc_fmt_e                   issue_acc_fmt_i,

  // a write reaches the accumulator
  input logic                   land_i,
  input logic                   land_half_i,
  input logic [ACC_BLOCK_W-1:0] land_block_i,

  // block of the next instruction
  input  logic                       query_half_i,
  input  logic     [ACC_BLOCK_W-1:0] query_block_i,
  input  acc_fmt_e                   query_acc_fmt_i,
  output logic                       query_fmt_change_o,
  output logic                       any_inflight_o
);

  typedef logic [COUNT_W-1:0] count_t;

  // in-flight writes per block
  count_t   [ACC_HALVES-1:0][ACC_BLOCKS-1:0] count_d;
  count_t   [ACC_HALVES-1:0][ACC_BLOCKS-1:0] count_q;
  acc_fmt_e [ACC_HALVES-1:0][ACC_BLOCKS-1:0] fmt_q;
  logic     [ACC_HALVES-1:0][ACC_BLOCKS-1:0] inflight;
  logic     [ACC_HALVES-1:0][ACC_BLOCKS-1:0] issue_here;

  always_comb begin
    logic land_here;
    for (int unsigned h = 0; h < ACC_HALVES; h++) begin
      for (int unsigned b = 0; b < ACC_BLOCKS; b++) begin
        issue_here[h][b] = issue_i && (issue_half_i == (h == 1))
                        && (issue_block_i == ACC_BLOCK_W'(b));
        land_here = land_i && (land_half_i == (h == 1)) && (land_block_i == ACC_BLOCK_W'(b));
        case ({
          issue_here[h][b], land_here
        })
          2'b10:   count_d[h][b] = count_q[h][b] + 1'b1;
          2'b01:   count_d[h][b] = count_q[h][b] - 1'b1;
          default: count_d[h][b] = count_q[h][b];
        endcase
        inflight[h][b] = (count_q[h][b] != '0);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      fmt_q   <= '0;
    end else begin
      count_q <= count_d;
      for (int unsigned h = 0; h < ACC_HALVES; h++) begin
        for (int unsigned b = 0; b < ACC_BLOCKS; b++) begin
          if (issue_here[h][b]) begin
            fmt_q[h][b] <= issue_acc_fmt_i;
          end
        end
      end
    end
  end

  assign query_fmt_change_o = inflight[query_half_i][query_block_i]
                           && (fmt_q[query_half_i][query_block_i] != query_acc_fmt_i);
  assign any_inflight_o = |inflight;

  // counter range
  logic issue_lands;

  assign issue_lands = land_i && (land_half_i == issue_half_i) && (land_block_i == issue_block_i);

  `MXU_ASSERT(seq_hazard_no_underflow, land_i -> inflight[land_half_i][land_block_i])
  `MXU_ASSERT(seq_hazard_no_overflow,
              issue_i && !issue_lands -> (count_q[issue_half_i][issue_block_i] != '1))

endmodule
