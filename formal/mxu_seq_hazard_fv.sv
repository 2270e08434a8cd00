module mxu_seq_hazard_fv
  import mxu_pkg::*;
#(
  parameter int unsigned ROWS = 1,
  parameter int unsigned INFLIGHT_W = 2,
  parameter int unsigned PIPE_DEPTH = 4
) (
  input logic     clk_i,
  input logic     rst_ni,
  input cmd_t     cmd_i,
  input logic     cmd_start_i,
  input logic     srf_rd_ready_i,
  input logic     done_ready_i,
  input logic     land_i,
  input acc_fmt_e land_fmt_i
);

  localparam int unsigned COUNT_W = $clog2(PIPE_DEPTH + 1);

  logic              cmd_ready;
  logic              done_valid;
  done_t             done;
  logic              busy;
  logic              srf_rd_en;
  logic        [1:0] srf_rd_a_tile;
  logic        [2:0] srf_rd_b_block;
  logic        [3:0] srf_rd_a_row;
  logic              srf_release;
  math_issue_t       issue;
  acc_wr_t           acc_wr;
  math_perf_t        perf;

  mxu_seq #(
    .ROWS      (ROWS),
    .INFLIGHT_W(INFLIGHT_W)
  ) u_dut (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .cmd_i           (cmd_i),
    .cmd_start_i     (cmd_start_i),
    .cmd_ready_o     (cmd_ready),
    .done_valid_o    (done_valid),
    .done_o          (done),
    .done_ready_i    (done_ready_i),
    .busy_o          (busy),
    .srf_rd_en_o     (srf_rd_en),
    .srf_rd_a_tile_o (srf_rd_a_tile),
    .srf_rd_b_block_o(srf_rd_b_block),
    .srf_rd_a_row_o  (srf_rd_a_row),
    .srf_rd_ready_i  (srf_rd_ready_i),
    .srf_release_o   (srf_release),
    .issue_o         (issue),
    .acc_wr_i        (acc_wr),
    .perf_o          (perf)
  );

  // reset in the first cycle only
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !init_q);
  end

  // command protocol
  always_comb begin
    if (cmd_start_i) begin
      assume (cmd_ready);
    end
  end

  // the math array is replaced by an in-order queue of issued writes, each landing in any later
  // cycle that land_i picks, so every pipeline latency of one cycle or more is covered
  typedef struct packed {
    logic                   valid;
    logic                   half;
    logic [ACC_BLOCK_W-1:0] block;
    logic                   last;
  } pipe_entry_t;

  pipe_entry_t [PIPE_DEPTH-1:0] pipe_q;
  pipe_entry_t [PIPE_DEPTH-1:0] pipe_d;
  pipe_entry_t                  issued;
  logic                         land;

  assign land = (land_i || pipe_q[PIPE_DEPTH-1].valid) && pipe_q[0].valid;

  always_comb begin
    acc_wr         = '0;
    acc_wr.valid   = land;
    acc_wr.half    = pipe_q[0].half;
    acc_wr.block   = pipe_q[0].block;
    acc_wr.acc_fmt = land_fmt_i;
    acc_wr.last    = pipe_q[0].last;
  end

  always_comb begin
    logic placed;
    issued       = '0;
    issued.valid = issue.valid;
    issued.half  = issue.half;
    issued.block = issue.block;
    issued.last  = issue.last;
    pipe_d       = pipe_q;
    if (land) begin
      pipe_d = pipe_q >> $bits(pipe_entry_t);
    end
    placed = !issue.valid;
    for (int unsigned e = 0; e < PIPE_DEPTH; e++) begin
      if (!placed && !pipe_d[e].valid) begin
        pipe_d[e] = issued;
        placed    = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pipe_q <= '0;
    end else begin
      pipe_q <= pipe_d;
    end
  end

  // completions whose last write has landed and that are not yet accepted
  logic [3:0] landed_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      landed_q <= '0;
    end else begin
      landed_q <= landed_q + 4'(land && pipe_q[0].last) - 4'(done_valid && done_ready_i);
    end
  end

  // writes in flight per block, counted in the model
  function automatic logic [COUNT_W-1:0] model_count(logic half, logic [ACC_BLOCK_W-1:0] block);
    logic [COUNT_W-1:0] count;
    count = '0;
    for (int unsigned e = 0; e < PIPE_DEPTH; e++) begin
      if (pipe_q[e].valid && (pipe_q[e].half == half) && (pipe_q[e].block == block)) begin
        count = count + 1'b1;
      end
    end
    return count;
  endfunction

  always_comb begin
    if (rst_ni) begin
      // an instruction that reads the accumulator finds no older write to its block in flight
      if (issue.valid && !issue.clear) begin
        assert (model_count(issue.half, issue.block) == '0);
      end

      // a completion is presented only after the command's last write has landed
      if (done_valid) begin
        assert (landed_q != '0);
      end

      // operand reads follow the bank handshake
      assert (srf_rd_en == issue.valid);
      if (srf_rd_en) begin
        assert (srf_rd_ready_i);
      end
      if (srf_release) begin
        assert (srf_rd_en);
      end

      // the model stays within its depth
      if (issue.valid && !land) begin
        assert (!pipe_q[PIPE_DEPTH-1].valid);
      end
    end
  end

  // the proof is not vacuous
  logic stalled_q;
  logic issued_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      stalled_q <= 1'b0;
      issued_q  <= 1'b0;
    end else begin
      stalled_q <= perf.stall_hazard;
      issued_q  <= issue.valid && issue.last;
    end
  end

  always_comb begin
    if (rst_ni) begin
      cover (stalled_q && issue.valid && !issue.clear);
      cover (perf.stall_hazard && issue.clear);
      cover (issued_q && issue.valid);
      cover (done_valid && done_ready_i && busy);
    end
  end

  // invariants that make the proof inductive
  always_comb begin
    if (rst_ni) begin
      for (int unsigned e = 1; e < PIPE_DEPTH; e++) begin
        if (pipe_q[e].valid) begin
          assert (pipe_q[e-1].valid);
        end
      end
      for (int unsigned h = 0; h < ACC_HALVES; h++) begin
        for (int unsigned b = 0; b < ACC_BLOCKS; b++) begin
          assert (COUNT_W'(u_dut.u_hazard.count_q[h][b]) == model_count(h == 1, ACC_BLOCK_W'(b)));
        end
      end
      assert (u_dut.landed_q == landed_q);
    end
  end

endmodule
