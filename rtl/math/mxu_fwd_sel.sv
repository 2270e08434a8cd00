`include "mxu_assert.svh"

module mxu_fwd_sel
  import mxu_pkg::*;
#(
  parameter  type         data_t    = slot_t,
  // cycles from the read stage inputs to the dst
  parameter  int unsigned DELAY     = ACC_RD_LATENCY,
  localparam int unsigned DISTANCES = 4,
  localparam int unsigned DIST_W    = $clog2(DISTANCES + 1),
  localparam int unsigned WHERE_W   = ACC_BLOCK_W + 1
) (
  input logic clk_i,
  input logic rst_ni,

  // instruction at the read stage and the writes ahead of it, by distance
  input  logic                            rd_valid_i,
  input  logic                            rd_clear_i,
  input  logic [WHERE_W-1:0]              rd_where_i,
  input  logic [DISTANCES:1]              ahead_valid_i,
  input  logic [DISTANCES:1][WHERE_W-1:0] ahead_where_i,
  output logic                            ram_rd_o,

  // dst at stage A
  input  data_t              ram_data_i,
  input  logic               wr_valid_i,
  input  data_t              wr_data_i,
  output logic               self_o,
  output logic  [DIST_W-1:0] dist_o,
  output data_t              dst_o
);

  localparam int unsigned WIDTH = $bits(data_t);

  typedef logic [WIDTH-1:0] bits_t;

  // one-hot source, bit 0 for the RAM, none for a cleared or empty stage
  typedef logic [DISTANCES:0] pick_t;

  // nearest write in flight to the same block
  logic  [DISTANCES:1] match;
  logic                dst_needed;
  pick_t               pick_rd;

  assign dst_needed = rd_valid_i && !rd_clear_i;

  for (genvar d = 1; d <= DISTANCES; d++) begin : g_match
    assign match[d] = dst_needed && ahead_valid_i[d] && (ahead_where_i[d] == rd_where_i);
  end

  always_comb begin
    logic found;
    found   = 1'b0;
    pick_rd = '0;
    for (int unsigned d = 1; d <= DISTANCES; d++) begin
      pick_rd[d] = match[d] && !found;
      found      = found || match[d];
    end
    pick_rd[0] = dst_needed && !found;
  end

  assign ram_rd_o = pick_rd[0];

  // source travels with the RAM read
  pick_t [DELAY-1:0] pick_q;
  pick_t             pick;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_q <= '0;
    end else begin
      pick_q[0] <= pick_rd;
      for (int unsigned s = 1; s < DELAY; s++) begin
        pick_q[s] <= pick_q[s-1];
      end
    end
  end

  assign pick = pick_q[DELAY-1];

  // the two results written before the one in the write stage
  logic  written_valid_q;
  data_t written_q;
  data_t older_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_valid_q <= 1'b0;
    end else begin
      written_valid_q <= wr_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_valid_i) begin
      written_q <= wr_data_i;
    end
    if (written_valid_q) begin
      older_q <= written_q;
    end
  end

  // distance 1 is the combiner's own result, so its data is not selected here
  assign self_o = pick[1];
  assign dst_o  = data_t'(({WIDTH{pick[0]}} & bits_t'(ram_data_i))
                       | ({WIDTH{pick[2]}} & bits_t'(wr_data_i))
                       | ({WIDTH{pick[3]}} & bits_t'(written_q))
                       | ({WIDTH{pick[4]}} & bits_t'(older_q)));

  always_comb begin
    dist_o = '0;
    for (int unsigned d = 1; d <= DISTANCES; d++) begin
      if (pick[d]) begin
        dist_o = DIST_W'(d);
      end
    end
  end

  // one source at most
  `MXU_ASSERT(fwd_sel_one_source, $onehot0(pick_rd))
  `MXU_ASSERT(fwd_sel_read_not_stale, ram_rd_o |-> (match == '0))
  `MXU_ASSERT(fwd_sel_written_held, pick[3] |-> written_valid_q)

endmodule
