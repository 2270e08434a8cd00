`include "mxu_assert.svh"

module mxu_fwd_sel
  import mxu_pkg::*;
  import mxu_math_pkg::*;
#(
  parameter  type         data_t    = slot_t,
  // request to dst cycles
  parameter  int unsigned DELAY     = ACC_RD_LATENCY + 1,
  // select register copies
  parameter  int unsigned GROUPS    = 1,
  localparam int unsigned DISTANCES = FWD_DISTANCES,
  localparam int unsigned DIST_W    = FWD_DIST_W,
  localparam int unsigned WHERE_W   = ACC_BLOCK_W + 1
) (
  input logic clk_i,
  input logic rst_ni,

  // request stage and writes ahead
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
  output logic  [GROUPS-1:0] self_o,
  output logic  [DIST_W-1:0] dist_o,
  output data_t              dst_o
);

  localparam int unsigned WIDTH = $bits(data_t);

  typedef logic [WIDTH-1:0] bits_t;

  // one-hot source pick
  typedef logic [DISTANCES:0] pick_t;

  // nearest write to the block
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

  // source delayed with the read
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

  always_comb begin
    dist_o = '0;
    for (int unsigned d = 1; d <= DISTANCES; d++) begin
      if (pick[d]) begin
        dist_o = DIST_W'(d);
      end
    end
  end

  // result before the write stage
  data_t written_q;

  always_ff @(posedge clk_i) begin
    if (wr_valid_i) begin
      written_q <= wr_data_i;
    end
  end

  // distances 3 and 4 share a held register and each bit group has its own selects, for a
  // one-level dst mux. distance 1 stays in the combiner
  localparam int unsigned GROUP_W = WIDTH / GROUPS;

  typedef logic [GROUP_W-1:0] group_t;

  hold_t  [GROUPS-1:0] hold_q;
  sel_t   [GROUPS-1:0] sel_q;
  logic   [GROUPS-1:0] self_q;
  group_t [GROUPS-1:0] held_q;
  bits_t               ram_bits;
  bits_t               result_bits;
  bits_t               written_bits;
  bits_t               dst;

  assign ram_bits     = bits_t'(ram_data_i);
  assign result_bits  = bits_t'(wr_data_i);
  assign written_bits = bits_t'(written_q);

  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    localparam int unsigned LOW = g * GROUP_W;

    // keep the copies from merging
    (* keep *)
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        hold_q[g] <= '0;
        sel_q[g]  <= '0;
        self_q[g] <= 1'b0;
      end else begin
        hold_q[g].fresh <= pick_q[DELAY-3][3];
        hold_q[g].any   <= pick_q[DELAY-3][3] || pick_q[DELAY-3][4];
        sel_q[g].ram    <= pick_q[DELAY-2][0];
        sel_q[g].result <= pick_q[DELAY-2][2];
        sel_q[g].held   <= pick_q[DELAY-2][3] || pick_q[DELAY-2][4];
        self_q[g]       <= pick_q[DELAY-2][1];
      end
    end

    always_ff @(posedge clk_i) begin
      if (hold_q[g].any) begin
        held_q[g] <= hold_q[g].fresh ? result_bits[LOW+:GROUP_W] : written_bits[LOW+:GROUP_W];
      end
    end

    assign dst[LOW+:GROUP_W] = ({GROUP_W{sel_q[g].ram}} & ram_bits[LOW+:GROUP_W])
                             | ({GROUP_W{sel_q[g].result}} & result_bits[LOW+:GROUP_W])
                             | ({GROUP_W{sel_q[g].held}} & held_q[g]);

    `MXU_ASSERT(
        fwd_sel_copies_agree,
        (sel_q[g] == sel_t'({pick[3] || pick[4], pick[2], pick[0]})) && (self_q[g] == pick[1]))
    `MXU_ASSERT(fwd_sel_held_written, hold_q[g].fresh |-> wr_valid_i)
  end

  assign dst_o  = data_t'(dst);
  assign self_o = self_q;

  if (DELAY < 3 || WIDTH % GROUPS != 0) begin : g_bad_params
    $error("the select copies need a delay of 3 or more and equal groups of bits");
  end

  // one source at most
  `MXU_ASSERT(fwd_sel_one_source, $onehot0(pick_rd))
  `MXU_ASSERT(fwd_sel_read_not_stale, ram_rd_o |-> (match == '0))

endmodule
