module mxu_sem_fv
  import mxu_pkg::*;
(
  input logic                        clk_i,
  input logic                        rst_ni,
  input logic                        run_i,
  input logic                        push_valid_i,
  input cmd_t                        push_cmd_i,
  input logic                        sem_req_valid_i,
  input sem_host_req_t               sem_req_i,
  input logic          [ENGINES-1:0] eng_cmd_ready_i,
  input logic          [ENGINES-1:0] eng_done_valid_i,
  input done_t         [ENGINES-1:0] eng_done_i
);

  localparam int unsigned COUNT_W = $clog2(ENGINES + 2);
  localparam int unsigned WIDE_W = SEM_W + 2;

  // push and queue outputs play no part in the semaphore checks
  // verilator lint_off UNUSEDSIGNAL
  logic                                       push_ack;
  logic                                       push_refused;
  refuse_e                                    push_reason;
  logic                                       sem_ack;
  logic                                       sem_refused;
  logic    [  SEM_COUNT-1:0][      SEM_W-1:0] sem_value;
  logic    [  SEM_COUNT-1:0][      SEM_W-1:0] sem_max;
  logic    [    ENGINES-1:0][CMD_COUNT_W-1:0] queue_count;
  logic    [    ENGINES-1:0][CMD_COUNT_W-1:0] queue_room;
  logic    [CMD_COUNT_W-1:0]                  pool_free;
  logic                                       queues_empty;
  // verilator lint_on UNUSEDSIGNAL
  logic    [    ENGINES-1:0]                  eng_cmd_valid;
  cmd_t    [    ENGINES-1:0]                  eng_cmd;
  logic    [    ENGINES-1:0]                  eng_cmd_start;
  logic    [    ENGINES-1:0]                  eng_sem_wait;
  logic    [    ENGINES-1:0]                  eng_done_ready;
  logic    [    ENGINES-1:0]                  done_valid;
  done_t   [    ENGINES-1:0]                  done;

  // the .sby script cuts out the pool and the push checker, so the decode registers are free
  // inputs each cycle and cover every command stream the pool can produce
  mxu_cmd #(
    .ROWS(1)
  ) u_dut (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .run_i           (run_i),
    .push_valid_i    (push_valid_i),
    .push_cmd_i      (push_cmd_i),
    .push_ack_o      (push_ack),
    .push_refused_o  (push_refused),
    .push_reason_o   (push_reason),
    .sem_req_valid_i (sem_req_valid_i),
    .sem_req_i       (sem_req_i),
    .sem_ack_o       (sem_ack),
    .sem_refused_o   (sem_refused),
    .sem_value_o     (sem_value),
    .sem_max_o       (sem_max),
    .queue_count_o   (queue_count),
    .queue_room_o    (queue_room),
    .pool_free_o     (pool_free),
    .queues_empty_o  (queues_empty),
    .eng_cmd_valid_o (eng_cmd_valid),
    .eng_cmd_o       (eng_cmd),
    .eng_cmd_ready_i (eng_cmd_ready_i),
    .eng_cmd_start_o (eng_cmd_start),
    .eng_sem_wait_o  (eng_sem_wait),
    .eng_done_valid_i(eng_done_valid_i),
    .eng_done_i      (eng_done_i),
    .eng_done_ready_o(eng_done_ready),
    .done_valid_o    (done_valid),
    .done_o          (done)
  );

  // reset in the first cycle only
  // the proof starts from this register's initial value, so it is set here and never reset
  // verilator lint_off PROCASSINIT
  logic init_q = 1'b1;
  // verilator lint_on PROCASSINIT

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !init_q);
  end

  // host and engine protocols
  logic                host_valid_q;
  logic  [ENGINES-1:0] done_stalled_q;
  done_t [ENGINES-1:0] done_held_q;

  always_ff @(posedge clk_i) begin
    host_valid_q   <= sem_req_valid_i && !init_q;
    done_stalled_q <= eng_done_valid_i & ~eng_done_ready & {ENGINES{!init_q}};
    done_held_q    <= eng_done_i;
  end

  always_comb begin
    if (host_valid_q) begin
      assume (!sem_req_valid_i);
    end
    for (int unsigned e = 0; e < ENGINES; e++) begin
      if (done_stalled_q[e]) begin
        assume (eng_done_valid_i[e]);
        assume (eng_done_i[e] == done_held_q[e]);
      end
    end
  end

  // requests and grants seen at the engine ports
  cmd_head_t [ENGINES-1:0] head;
  logic      [ENGINES-1:0] wait_req;
  logic      [ENGINES-1:0] wait_gnt;
  logic      [ENGINES-1:0] post_req;
  logic      [ENGINES-1:0] post_taken;
  logic      [ENGINES-1:0] sem_post_gnt;

  assign sem_post_gnt = u_dut.u_sem.post_gnt_o;

  always_comb begin
    for (int unsigned e = 0; e < ENGINES; e++) begin
      head[e]       = eng_cmd[e][31:0];
      wait_req[e]   = eng_cmd_valid[e] && eng_cmd_ready_i[e] && run_i && head[e].wait_en;
      wait_gnt[e]   = eng_cmd_start[e] && head[e].wait_en;
      post_req[e]   = eng_done_valid_i[e] && eng_done_i[e].post_en;
      post_taken[e] = done_valid[e] && done[e].post_en;
    end
  end

  // per-semaphore counts of the cycle
  logic [SEM_COUNT-1:0]              host_write;
  logic [SEM_COUNT-1:0]              host_post;
  logic [SEM_COUNT-1:0][COUNT_W-1:0] waits;
  logic [SEM_COUNT-1:0][COUNT_W-1:0] posts;
  logic [SEM_COUNT-1:0]              wait_refused;
  logic [SEM_COUNT-1:0]              post_refused;
  logic [SEM_COUNT-1:0][COUNT_W-1:0] post_reqs;
  logic [SEM_COUNT-1:0][ WIDE_W-1:0] base;
  logic [SEM_COUNT-1:0][ WIDE_W-1:0] room;
  logic [SEM_COUNT-1:0]              host_post_room;

  always_comb begin
    for (int unsigned s = 0; s < SEM_COUNT; s++) begin
      host_write[s] = sem_req_valid_i && (sem_req_i.op == SEM_OP_WRITE)
                   && (32'(sem_req_i.idx) == s) && (sem_req_i.value <= sem_req_i.max);
      host_post[s] = sem_req_valid_i && (sem_req_i.op == SEM_OP_POST) && (32'(sem_req_i.idx) == s);
      waits[s] = '0;
      posts[s] = '0;
      wait_refused[s] = 1'b0;
      post_refused[s] = 1'b0;
      post_reqs[s] = '0;
      for (int unsigned e = 0; e < ENGINES; e++) begin
        if (32'(head[e].wait_sem) == s) begin
          waits[s]        = waits[s] + COUNT_W'(wait_gnt[e]);
          wait_refused[s] = wait_refused[s] || (wait_req[e] && !wait_gnt[e]);
        end
        if (32'(eng_done_i[e].post_sem) == s) begin
          posts[s]        = posts[s] + COUNT_W'(post_taken[e]);
          post_refused[s] = post_refused[s] || (post_req[e] && !post_taken[e]);
          post_reqs[s]    = post_reqs[s] + COUNT_W'(post_req[e]);
        end
      end
      if (host_write[s]) begin
        base[s] = WIDE_W'(sem_req_i.value);
        room[s] = WIDE_W'(sem_req_i.max) - WIDE_W'(sem_req_i.value);
      end else begin
        base[s] = WIDE_W'(sem_value[s]);
        room[s] = WIDE_W'(sem_max[s]) - WIDE_W'(sem_value[s]);
      end
      host_post_room[s] = WIDE_W'(posts[s]) < room[s];
    end
  end

  // previous cycle
  logic                                past_q;
  logic                                first_q;
  logic [SEM_COUNT-1:0]                host_write_q;
  logic [SEM_COUNT-1:0]                host_post_q;
  logic [SEM_COUNT-1:0]                host_post_room_q;
  logic                                host_bad_write_q;
  logic [    SEM_W-1:0]                written_max_q;
  logic [SEM_COUNT-1:0][  COUNT_W-1:0] waits_q;
  logic [SEM_COUNT-1:0][  COUNT_W-1:0] posts_q;
  logic [SEM_COUNT-1:0][   WIDE_W-1:0] base_q;
  logic [SEM_COUNT-1:0][    SEM_W-1:0] max_q;
  logic [  ENGINES-1:0]                post_open_q;
  logic [  ENGINES-1:0][SEM_IDX_W-1:0] post_sem_q;

  always_ff @(posedge clk_i) begin
    past_q <= !init_q;
    first_q <= init_q;
    host_write_q <= host_write;
    host_post_q <= host_post;
    host_post_room_q <= host_post_room;
    host_bad_write_q <= sem_req_valid_i && (sem_req_i.op == SEM_OP_WRITE)
                     && (sem_req_i.value > sem_req_i.max);
    written_max_q <= sem_req_i.max;
    waits_q <= waits;
    posts_q <= posts;
    base_q <= base;
    max_q <= sem_max;
    post_open_q <= post_req & ~post_taken;
    for (int unsigned e = 0; e < ENGINES; e++) begin
      post_sem_q[e] <= eng_done_i[e].post_sem;
    end
  end

  always_comb begin
    if (rst_ni) begin
      // reset values
      if (first_q) begin
        for (int unsigned s = 0; s < SEM_COUNT; s++) begin
          assert (sem_value[s] == '0);
          assert (sem_max[s] == '1);
        end
        assert (!sem_ack && !sem_refused);
      end

      for (int unsigned e = 0; e < ENGINES; e++) begin
        // an accepted done with a post is exactly a granted post
        assert (post_taken[e] == sem_post_gnt[e]);
        assert (!sem_post_gnt[e] || post_req[e]);

        // a refused post is not accepted, so it is still presented next cycle
        if (post_req[e] && !sem_post_gnt[e]) begin
          assert (!eng_done_ready[e]);
        end
        if (past_q && post_open_q[e]) begin
          assert (post_req[e] && (eng_done_i[e].post_sem == post_sem_q[e]));
        end

        // fixed priority, lower engine index first
        for (int unsigned f = 0; f < e; f++) begin
          if (wait_gnt[e] && wait_req[f] && (head[f].wait_sem == head[e].wait_sem)) begin
            assert (wait_gnt[f]);
          end
          if (post_taken[e] && post_req[f] && (eng_done_i[f].post_sem == eng_done_i[e].post_sem))
          begin
            assert (post_taken[f]);
          end
        end

        // start rule and the wait stall flag
        if (eng_cmd_start[e]) begin
          assert (eng_cmd_valid[e] && eng_cmd_ready_i[e] && run_i);
        end
        assert (eng_sem_wait[e] == (wait_req[e] && !wait_gnt[e]));
      end

      for (int unsigned s = 0; s < SEM_COUNT; s++) begin
        assert (sem_value[s] <= sem_max[s]);

        // waits up to the value at the start of the cycle, none on a semaphore being written
        assert (WIDE_W'(waits[s]) <= WIDE_W'(sem_value[s]));
        if (host_write[s]) begin
          assert (waits[s] == '0);
        end

        // posts up to the room, and a refused request only once the room is used
        assert (WIDE_W'(posts[s]) <= room[s]);
        if (wait_refused[s]) begin
          assert (host_write[s] || (WIDE_W'(waits[s]) == WIDE_W'(sem_value[s])));
        end
        if (post_refused[s]) begin
          assert (WIDE_W'(posts[s]) == room[s]);
        end
      end

      if (past_q) begin
        // value and max follow the granted requests of the previous cycle
        for (int unsigned s = 0; s < SEM_COUNT; s++) begin
          assert (WIDE_W'(sem_value[s]) == base_q[s] + WIDE_W'(posts_q[s])
                  + WIDE_W'(host_post_q[s] && sem_ack) - WIDE_W'(waits_q[s]));
          assert (sem_max[s] == (host_write_q[s] ? written_max_q : max_q[s]));
        end

        // host answers
        assert (!(sem_ack && sem_refused));
        assert ((sem_ack || sem_refused) == host_valid_q);
        if (host_bad_write_q) begin
          assert (sem_refused);
        end
        if (host_write_q != '0) begin
          assert (sem_ack);
        end
        if (host_post_q != '0) begin
          assert (sem_ack == ((host_post_q & host_post_room_q) != '0));
        end
      end

      // collisions reached
      for (int unsigned s = 0; s < SEM_COUNT; s++) begin
        cover ((32'(post_reqs[s]) == ENGINES) && (posts[s] != '0) && post_refused[s]);
        cover (host_write[s] && (posts[s] != '0) && post_refused[s]);
        cover ((waits[s] != '0) && wait_refused[s] && (posts[s] != '0));
        cover (past_q && host_post_q[s] && (posts_q[s] != '0) && sem_refused);
      end
    end
  end

endmodule
