`include "mxu_assert.svh"

module mxu_sem
  import mxu_pkg::*;
(
  input  logic                                         clk_i,
  input  logic                                         rst_ni,
  input  logic          [  ENGINES-1:0]                wait_req_i,
  input  logic          [  ENGINES-1:0][SEM_IDX_W-1:0] wait_sem_i,
  output logic          [  ENGINES-1:0]                wait_gnt_o,
  input  logic          [  ENGINES-1:0]                post_req_i,
  input  logic          [  ENGINES-1:0][SEM_IDX_W-1:0] post_sem_i,
  output logic          [  ENGINES-1:0]                post_gnt_o,
  input  logic                                         host_valid_i,
  input  sem_host_req_t                                host_req_i,
  output logic                                         host_ack_o,
  output logic                                         host_refused_o,
  output logic          [SEM_COUNT-1:0][    SEM_W-1:0] value_o,
  output logic          [SEM_COUNT-1:0][    SEM_W-1:0] max_o
);

  localparam int unsigned GRANT_W = $clog2(ENGINES + 1);
  localparam int unsigned SUM_W = SEM_W + 2;
  localparam logic [SEM_W-1:0] MAX_RESET = '1;

  logic [SEM_COUNT-1:0][SEM_W-1:0] value_d, value_q;
  logic [SEM_COUNT-1:0][SEM_W-1:0] max_d, max_q;

  // host request
  logic host_write;
  logic host_write_bad;
  logic host_post;

  assign host_write_bad = host_valid_i && (host_req_i.op == SEM_OP_WRITE)
                       && (host_req_i.value > host_req_i.max);
  assign host_write = host_valid_i && (host_req_i.op == SEM_OP_WRITE) && !host_write_bad;
  assign host_post = host_valid_i && (host_req_i.op == SEM_OP_POST);

  // starting value and post room
  logic [SEM_COUNT-1:0]            write_here;
  logic [SEM_COUNT-1:0][SEM_W-1:0] base_value;
  logic [SEM_COUNT-1:0][SEM_W-1:0] post_room;
  logic [SEM_COUNT-1:0][SEM_W-1:0] wait_room;

  always_comb begin
    for (int unsigned s = 0; s < SEM_COUNT; s++) begin
      write_here[s] = host_write && (32'(host_req_i.idx) == s);
      if (write_here[s]) begin
        base_value[s] = host_req_i.value;
        post_room[s]  = host_req_i.max - host_req_i.value;
        wait_room[s]  = '0;
      end else begin
        base_value[s] = value_q[s];
        post_room[s]  = max_q[s] - value_q[s];
        wait_room[s]  = value_q[s];
      end
    end
  end

  // engine grants by priority
  always_comb begin
    for (int unsigned e = 0; e < ENGINES; e++) begin
      logic [GRANT_W-1:0] waits_ahead;
      logic [GRANT_W-1:0] posts_ahead;
      waits_ahead = '0;
      posts_ahead = '0;
      for (int unsigned f = 0; f < e; f++) begin
        if (wait_req_i[f] && (wait_sem_i[f] == wait_sem_i[e])) begin
          waits_ahead = waits_ahead + GRANT_W'(1'b1);
        end
        if (post_req_i[f] && (post_sem_i[f] == post_sem_i[e])) begin
          posts_ahead = posts_ahead + GRANT_W'(1'b1);
        end
      end
      wait_gnt_o[e] = wait_req_i[e] && (SUM_W'(waits_ahead) < SUM_W'(wait_room[wait_sem_i[e]]));
      post_gnt_o[e] = post_req_i[e] && (SUM_W'(posts_ahead) < SUM_W'(post_room[post_sem_i[e]]));
    end
  end

  // new values
  logic [SEM_COUNT-1:0]            host_post_gnt;
  logic [SEM_COUNT-1:0][SUM_W-1:0] next_wide;

  always_comb begin
    for (int unsigned s = 0; s < SEM_COUNT; s++) begin
      logic [GRANT_W-1:0] waits;
      logic [GRANT_W-1:0] posts;
      waits = '0;
      posts = '0;
      for (int unsigned e = 0; e < ENGINES; e++) begin
        if (wait_gnt_o[e] && (32'(wait_sem_i[e]) == s)) begin
          waits = waits + GRANT_W'(1'b1);
        end
        if (post_gnt_o[e] && (32'(post_sem_i[e]) == s)) begin
          posts = posts + GRANT_W'(1'b1);
        end
      end
      host_post_gnt[s] = host_post && (32'(host_req_i.idx) == s)
                      && (SUM_W'(posts) < SUM_W'(post_room[s]));
      next_wide[s] = SUM_W'(base_value[s]) + SUM_W'(posts) + SUM_W'(host_post_gnt[s])
                   - SUM_W'(waits);
      value_d[s] = next_wide[s][SEM_W-1:0];
      max_d[s] = write_here[s] ? host_req_i.max : max_q[s];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      value_q <= '0;
      for (int unsigned s = 0; s < SEM_COUNT; s++) begin
        max_q[s] <= MAX_RESET;
      end
    end else begin
      value_q <= value_d;
      max_q   <= max_d;
    end
  end

  // host answer
  logic host_refused;
  logic host_ack_q;
  logic host_refused_q;

  assign host_refused = host_write_bad || (host_post && (host_post_gnt == '0));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      host_ack_q     <= 1'b0;
      host_refused_q <= 1'b0;
    end else begin
      host_ack_q     <= host_valid_i && !host_refused;
      host_refused_q <= host_refused;
    end
  end

  assign host_ack_o     = host_ack_q;
  assign host_refused_o = host_refused_q;
  assign value_o        = value_q;
  assign max_o          = max_q;

`ifndef SYNTHESIS
  // disable iff reads rst_ni as a synchronous signal in the lint model only
  // verilator lint_off SYNCASYNCNET

  // checks
  logic [SEM_COUNT-1:0] value_in_range;
  logic [SEM_COUNT-1:0] next_in_range;
  logic [  ENGINES-1:0] wait_on_written;

  always_comb begin
    for (int unsigned s = 0; s < SEM_COUNT; s++) begin
      value_in_range[s] = value_q[s] <= max_q[s];
      next_in_range[s]  = next_wide[s] <= SUM_W'(max_d[s]);
    end
    for (int unsigned e = 0; e < ENGINES; e++) begin
      wait_on_written[e] = wait_gnt_o[e] && write_here[wait_sem_i[e]];
    end
  end

  // grants per semaphore
  logic [SEM_COUNT-1:0][SUM_W-1:0] waits_granted;
  logic [SEM_COUNT-1:0][SUM_W-1:0] posts_granted;
  logic [SEM_COUNT-1:0]            waits_within_value;
  logic [SEM_COUNT-1:0]            waits_refused_at_value;
  logic [SEM_COUNT-1:0]            posts_refused_at_room;
  logic [  ENGINES-1:0]            wait_order_kept;
  logic [  ENGINES-1:0]            post_order_kept;

  always_comb begin
    for (int unsigned s = 0; s < SEM_COUNT; s++) begin
      waits_granted[s]          = '0;
      posts_granted[s]          = '0;
      waits_refused_at_value[s] = 1'b1;
      posts_refused_at_room[s]  = 1'b1;
      for (int unsigned e = 0; e < ENGINES; e++) begin
        if (32'(wait_sem_i[e]) == s) begin
          waits_granted[s] = waits_granted[s] + SUM_W'(wait_gnt_o[e]);
        end
        if (32'(post_sem_i[e]) == s) begin
          posts_granted[s] = posts_granted[s] + SUM_W'(post_gnt_o[e]);
        end
      end
      for (int unsigned e = 0; e < ENGINES; e++) begin
        if (wait_req_i[e] && !wait_gnt_o[e] && (32'(wait_sem_i[e]) == s)) begin
          waits_refused_at_value[s] = write_here[s] || (waits_granted[s] == SUM_W'(value_q[s]));
        end
        if (post_req_i[e] && !post_gnt_o[e] && (32'(post_sem_i[e]) == s)) begin
          posts_refused_at_room[s] = posts_granted[s] == SUM_W'(post_room[s]);
        end
      end
      waits_within_value[s] = waits_granted[s] <= SUM_W'(value_q[s]);
    end
    for (int unsigned e = 0; e < ENGINES; e++) begin
      wait_order_kept[e] = 1'b1;
      post_order_kept[e] = 1'b1;
      for (int unsigned f = 0; f < e; f++) begin
        if (wait_gnt_o[e] && wait_req_i[f] && !wait_gnt_o[f] && (wait_sem_i[f] == wait_sem_i[e]))
        begin
          wait_order_kept[e] = 1'b0;
        end
        if (post_gnt_o[e] && post_req_i[f] && !post_gnt_o[f] && (post_sem_i[f] == post_sem_i[e]))
        begin
          post_order_kept[e] = 1'b0;
        end
      end
    end
  end

  // value, max and host answer of the next cycle, from the ports only
  logic                            host_write_ok;
  logic [SEM_COUNT-1:0]            host_written;
  logic [SEM_COUNT-1:0]            host_post_promised;
  logic [SEM_COUNT-1:0][SUM_W-1:0] value_promised;
  logic [SEM_COUNT-1:0][SEM_W-1:0] max_promised;
  logic                            ack_promised;

  always_comb begin
    host_write_ok = host_valid_i && (host_req_i.op == SEM_OP_WRITE)
                 && (host_req_i.value <= host_req_i.max);
    for (int unsigned s = 0; s < SEM_COUNT; s++) begin
      host_written[s] = host_write_ok && (32'(host_req_i.idx) == s);
      host_post_promised[s] = host_valid_i && (host_req_i.op == SEM_OP_POST)
                          && (32'(host_req_i.idx) == s)
                          && (posts_granted[s] < SUM_W'(max_o[s]) - SUM_W'(value_o[s]));
      value_promised[s] = SUM_W'(host_written[s] ? host_req_i.value : value_o[s])
                        + posts_granted[s] + SUM_W'(host_post_promised[s]) - waits_granted[s];
      max_promised[s] = host_written[s] ? host_req_i.max : max_o[s];
    end
    ack_promised = host_write_ok || (host_post_promised != '0);
  end

  // the check registers start from the reset values of the semaphores
  logic                            host_valid_q;
  logic [SEM_COUNT-1:0][SUM_W-1:0] value_promised_q;
  logic [SEM_COUNT-1:0][SEM_W-1:0] max_promised_q;
  logic                            ack_promised_q;
  logic                            refusal_promised_q;
  logic [SEM_COUNT-1:0][SUM_W-1:0] value_wide;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      host_valid_q       <= 1'b0;
      value_promised_q   <= '0;
      max_promised_q     <= '1;
      ack_promised_q     <= 1'b0;
      refusal_promised_q <= 1'b0;
    end else begin
      host_valid_q       <= host_valid_i;
      value_promised_q   <= value_promised;
      max_promised_q     <= max_promised;
      ack_promised_q     <= ack_promised;
      refusal_promised_q <= host_valid_i && !ack_promised;
    end
  end

  always_comb begin
    for (int unsigned s = 0; s < SEM_COUNT; s++) begin
      value_wide[s] = SUM_W'(value_o[s]);
    end
  end

  `MXU_ASSERT(sem_value_in_range, value_in_range == '1)
  `MXU_ASSERT(sem_waits_within_value, waits_within_value == '1)
  `MXU_ASSERT(sem_waits_refused_at_value, waits_refused_at_value == '1)
  `MXU_ASSERT(sem_posts_refused_at_room, posts_refused_at_room == '1)
  `MXU_ASSERT(sem_wait_priority, wait_order_kept == '1)
  `MXU_ASSERT(sem_post_priority, post_order_kept == '1)
  `MXU_ASSERT(sem_next_in_range, next_in_range == '1)
  `MXU_ASSERT(sem_wait_gnt_has_req, (wait_gnt_o & ~wait_req_i) == '0)
  `MXU_ASSERT(sem_post_gnt_has_req, (post_gnt_o & ~post_req_i) == '0)
  `MXU_ASSERT(sem_no_wait_on_write, wait_on_written == '0)
  `MXU_ASSERT(sem_value_promised, value_wide == value_promised_q)
  `MXU_ASSERT(sem_max_promised, max_o == max_promised_q)
  `MXU_ASSERT(sem_host_answer, {host_ack_o, host_refused_o} == {ack_promised_q, refusal_promised_q})
  `MXU_ASSERT_KNOWN(sem_req_known, {wait_req_i, post_req_i, host_valid_i})
  `MXU_ASSUME(sem_host_one_at_a_time, !(host_valid_q && host_valid_i))

  `MXU_COVER(sem_posts_held_at_max, (post_req_i != '0) && (post_gnt_o == '0))
  `MXU_COVER(sem_waits_partly_granted, (wait_gnt_o != '0) && (wait_gnt_o != wait_req_i))
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
