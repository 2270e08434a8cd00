`include "mxu_assert.svh"

module mxu_cmd
  import mxu_pkg::*;
#(
  parameter int unsigned ROWS = 8
) (
  input logic clk_i,
  input logic rst_ni,
  input logic run_i,

  // push from the staging registers
  input  logic    push_valid_i,
  input  cmd_t    push_cmd_i,
  output logic    push_ack_o,
  output logic    push_refused_o,
  output refuse_e push_reason_o,

  // host semaphore access
  input  logic                                     sem_req_valid_i,
  input  sem_host_req_t                            sem_req_i,
  output logic                                     sem_ack_o,
  output logic                                     sem_refused_o,
  output logic          [SEM_COUNT-1:0][SEM_W-1:0] sem_value_o,
  output logic          [SEM_COUNT-1:0][SEM_W-1:0] sem_max_o,

  // queue status
  output logic [    ENGINES-1:0][CMD_COUNT_W-1:0] queue_count_o,
  output logic [    ENGINES-1:0][CMD_COUNT_W-1:0] queue_room_o,
  output logic [CMD_COUNT_W-1:0]                  pool_free_o,
  output logic                                    queues_empty_o,

  // engine commands
  output logic  [ENGINES-1:0] eng_cmd_valid_o,
  output cmd_t  [ENGINES-1:0] eng_cmd_o,
  input  logic  [ENGINES-1:0] eng_cmd_ready_i,
  output logic  [ENGINES-1:0] eng_cmd_start_o,
  output logic  [ENGINES-1:0] eng_sem_wait_o,
  input  logic  [ENGINES-1:0] eng_done_valid_i,
  input  done_t [ENGINES-1:0] eng_done_i,
  output logic  [ENGINES-1:0] eng_done_ready_o,

  // accepted completions
  output logic  [ENGINES-1:0] done_valid_o,
  output done_t [ENGINES-1:0] done_o
);

  // push check
  logic    check_valid;
  refuse_e check_reason;
  engine_e check_list;

  mxu_cmd_check #(
    .ROWS(ROWS)
  ) u_check (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .valid_i (push_valid_i),
    .cmd_i   (push_cmd_i),
    .valid_o (check_valid),
    .reason_o(check_reason),
    .list_o  (check_list)
  );

  // room is decided a cycle later, while the staging registers still hold the command
  logic                                       push;
  refuse_e                                    push_reason;
  logic    [    ENGINES-1:0][CMD_COUNT_W-1:0] queue_room;
  logic    [CMD_COUNT_W-1:0]                  pool_free;

  always_comb begin
    if (check_reason != REFUSE_NONE) begin
      push_reason = check_reason;
    end else if (pool_free == '0) begin
      push_reason = REFUSE_FULL;
    end else if (queue_room[check_list] == '0) begin
      push_reason = REFUSE_LIST_FULL;
    end else begin
      push_reason = REFUSE_NONE;
    end
  end

  assign push = check_valid && (push_reason == REFUSE_NONE);

  logic    push_ack_q;
  logic    push_refused_q;
  refuse_e push_reason_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_ack_q     <= 1'b0;
      push_refused_q <= 1'b0;
      push_reason_q  <= REFUSE_NONE;
    end else begin
      push_ack_q     <= push;
      push_refused_q <= check_valid && !push;
      if (check_valid) begin
        push_reason_q <= push_reason;
      end
    end
  end

  assign push_ack_o     = push_ack_q;
  assign push_refused_o = push_refused_q;
  assign push_reason_o  = push_reason_q;

  // command pool and decode registers
  logic [ENGINES-1:0] dec_valid;
  cmd_t [ENGINES-1:0] dec_cmd;
  logic [ENGINES-1:0] start;

  mxu_cmd_pool u_pool (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .push_i       (push),
    .push_list_i  (check_list),
    .push_cmd_i   (push_cmd_i),
    .start_i      (start),
    .dec_valid_o  (dec_valid),
    .dec_cmd_o    (dec_cmd),
    .queue_count_o(queue_count_o),
    .queue_room_o (queue_room),
    .free_o       (pool_free),
    .empty_o      (queues_empty_o)
  );

  assign queue_room_o = queue_room;
  assign pool_free_o  = pool_free;

  // start rule and completion posts
  logic      [ENGINES-1:0]                can_start;
  logic      [ENGINES-1:0]                wait_req;
  logic      [ENGINES-1:0][SEM_IDX_W-1:0] wait_sem;
  logic      [ENGINES-1:0]                wait_gnt;
  logic      [ENGINES-1:0]                post_req;
  logic      [ENGINES-1:0][SEM_IDX_W-1:0] post_sem;
  logic      [ENGINES-1:0]                post_gnt;
  cmd_head_t [ENGINES-1:0]                dec_head;

  always_comb begin
    for (int unsigned e = 0; e < ENGINES; e++) begin
      dec_head[e]  = dec_cmd[e][31:0];
      can_start[e] = dec_valid[e] && eng_cmd_ready_i[e] && run_i;
      wait_req[e]  = can_start[e] && dec_head[e].wait_en;
      wait_sem[e]  = dec_head[e].wait_sem;
      post_req[e]  = eng_done_valid_i[e] && eng_done_i[e].post_en;
      post_sem[e]  = eng_done_i[e].post_sem;
    end
  end

  assign start            = can_start & (~wait_req | wait_gnt);
  assign eng_done_ready_o = ~post_req | post_gnt;

  mxu_sem u_sem (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .wait_req_i    (wait_req),
    .wait_sem_i    (wait_sem),
    .wait_gnt_o    (wait_gnt),
    .post_req_i    (post_req),
    .post_sem_i    (post_sem),
    .post_gnt_o    (post_gnt),
    .host_valid_i  (sem_req_valid_i),
    .host_req_i    (sem_req_i),
    .host_ack_o    (sem_ack_o),
    .host_refused_o(sem_refused_o),
    .value_o       (sem_value_o),
    .max_o         (sem_max_o)
  );

  assign eng_cmd_valid_o = dec_valid;
  assign eng_cmd_o       = dec_cmd;
  assign eng_cmd_start_o = start;
  assign eng_sem_wait_o  = wait_req & ~wait_gnt;
  assign done_valid_o    = eng_done_valid_i & eng_done_ready_o;
  assign done_o          = eng_done_i;

`ifndef SYNTHESIS
  // disable iff reads rst_ni as a synchronous signal in the lint model only
  // verilator lint_off SYNCASYNCNET

  // push protocol: one request at a time, command held until the answer
  logic  [        1:0] push_pending_q;
  logic                push_answer_due_q;
  cmd_t                push_cmd_q;

  // completions stalled and decode registers not started in the previous cycle
  logic  [ENGINES-1:0] done_stalled_q;
  logic  [ENGINES-1:0] decode_waiting_q;
  done_t [ENGINES-1:0] done_q;
  cmd_t  [ENGINES-1:0] dec_cmd_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_pending_q    <= '0;
      push_answer_due_q <= 1'b0;
      done_stalled_q    <= '0;
      decode_waiting_q  <= '0;
    end else begin
      push_pending_q    <= {check_valid, push_valid_i};
      push_answer_due_q <= push_pending_q[0];
      done_stalled_q    <= eng_done_valid_i & ~eng_done_ready_o;
      decode_waiting_q  <= dec_valid & ~start;
    end
  end

  // payloads are compared only behind a flag set from reset
  always_ff @(posedge clk_i) begin
    push_cmd_q <= push_cmd_i;
    done_q     <= eng_done_i;
    dec_cmd_q  <= dec_cmd;
  end

  logic [ENGINES-1:0] done_held;
  logic [ENGINES-1:0] decode_held;

  always_comb begin
    for (int unsigned e = 0; e < ENGINES; e++) begin
      done_held[e]   = eng_done_valid_i[e] && (eng_done_i[e] == done_q[e]);
      decode_held[e] = dec_valid[e] && (dec_cmd[e] == dec_cmd_q[e]);
    end
  end

  // accepted pushes per list, each to be started once and in push order
  // verilator lint_off UNUSEDSIGNAL
  // the opcode and unit_b give the list
  cmd_head_t                                requested_head;
  // verilator lint_on UNUSEDSIGNAL
  cmd_t                                     requested_cmd_q;
  engine_e                                  requested_list;
  logic      [ENGINES-1:0]                  pushed;
  cmd_t                                     pushed_cmd_q    [ENGINES][CMD_DEPTH];
  logic      [ENGINES-1:0][  CMD_PTR_W-1:0] pushed_wr_q;
  logic      [ENGINES-1:0][  CMD_PTR_W-1:0] pushed_rd_q;
  logic      [ENGINES-1:0][CMD_COUNT_W-1:0] pushed_count_q;
  logic      [ENGINES-1:0][CMD_COUNT_W-1:0] queued;
  cmd_t      [ENGINES-1:0]                  oldest;
  cmd_head_t [ENGINES-1:0]                  decoded_head;

  assign requested_head = requested_cmd_q[31:0];

  always_comb begin
    // verilator lint_off UNUSEDSIGNAL
    unpack_spec_t requested_spec;
    // verilator lint_on UNUSEDSIGNAL
    requested_spec = requested_head.spec;
    case (requested_head.opcode)
      OPC_UNPACK: requested_list = requested_spec.unit_b ? ENG_UNPACK_B : ENG_UNPACK_A;
      OPC_MATH:   requested_list = ENG_MATH;
      OPC_PACK:   requested_list = ENG_PACK;
      OPC_DMA:    requested_list = ENG_DMA;
      default:    requested_list = ENG_DMA;
    endcase
    for (int unsigned e = 0; e < ENGINES; e++) begin
      pushed[e] = push_ack_o && (32'(requested_list) == e);
      queued[e] = pushed_count_q[e] + CMD_COUNT_W'(pushed[e]);
      oldest[e] = (pushed_count_q[e] == '0) ? requested_cmd_q : pushed_cmd_q[e][pushed_rd_q[e]];
      decoded_head[e] = eng_cmd_o[e][31:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      requested_cmd_q <= '0;
      pushed_wr_q     <= '0;
      pushed_rd_q     <= '0;
      pushed_count_q  <= '0;
    end else begin
      if (push_valid_i) begin
        requested_cmd_q <= push_cmd_i;
      end
      for (int unsigned e = 0; e < ENGINES; e++) begin
        pushed_wr_q[e]    <= pushed_wr_q[e] + CMD_PTR_W'(pushed[e]);
        pushed_rd_q[e]    <= pushed_rd_q[e] + CMD_PTR_W'(eng_cmd_start_o[e]);
        pushed_count_q[e] <= queued[e] - CMD_COUNT_W'(eng_cmd_start_o[e]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned e = 0; e < ENGINES; e++) begin
      if (pushed[e]) begin
        pushed_cmd_q[e][pushed_wr_q[e]] <= requested_cmd_q;
      end
    end
  end

  // semaphore grants seen at the ports
  localparam int unsigned SEM_SUM_W = SEM_W + 3;

  logic [SEM_COUNT-1:0][SEM_SUM_W-1:0] waits_seen;
  logic [SEM_COUNT-1:0][SEM_SUM_W-1:0] posts_seen;
  logic [  ENGINES-1:0][SEM_SUM_W-1:0] waits_ahead;
  logic [SEM_COUNT-1:0]                host_write_seen;

  always_comb begin
    waits_seen = '0;
    posts_seen = '0;
    for (int unsigned e = 0; e < ENGINES; e++) begin
      waits_ahead[e] = waits_seen[decoded_head[e].wait_sem];
      if (eng_cmd_start_o[e] && decoded_head[e].wait_en) begin
        waits_seen[decoded_head[e].wait_sem] += SEM_SUM_W'(1'b1);
      end
      if (done_valid_o[e] && done_o[e].post_en) begin
        posts_seen[done_o[e].post_sem] += SEM_SUM_W'(1'b1);
      end
    end
    for (int unsigned s = 0; s < SEM_COUNT; s++) begin
      host_write_seen[s] = sem_req_valid_i && (sem_req_i.op == SEM_OP_WRITE)
                        && (32'(sem_req_i.idx) == s);
    end
  end

  // semaphore value and max expected one cycle later
  logic                                         host_valid_q;
  sem_host_req_t                                host_req_q;
  logic          [SEM_COUNT-1:0][    SEM_W-1:0] value_q;
  logic          [SEM_COUNT-1:0][    SEM_W-1:0] max_q;
  logic          [SEM_COUNT-1:0][SEM_SUM_W-1:0] waits_q;
  logic          [SEM_COUNT-1:0][SEM_SUM_W-1:0] posts_q;
  logic          [SEM_COUNT-1:0]                value_follows;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      host_valid_q <= 1'b0;
      host_req_q   <= '0;
      value_q      <= '0;
      max_q        <= '1;
      waits_q      <= '0;
      posts_q      <= '0;
    end else begin
      host_valid_q <= sem_req_valid_i;
      host_req_q   <= sem_req_i;
      value_q      <= sem_value_o;
      max_q        <= sem_max_o;
      waits_q      <= waits_seen;
      posts_q      <= posts_seen;
    end
  end

  always_comb begin
    for (int unsigned s = 0; s < SEM_COUNT; s++) begin
      logic                 host_here;
      logic [SEM_SUM_W-1:0] expected;
      host_here = host_valid_q && sem_ack_o && (32'(host_req_q.idx) == s);
      expected  = SEM_SUM_W'(value_q[s]);
      if (host_here && (host_req_q.op == SEM_OP_WRITE)) begin
        expected = SEM_SUM_W'(host_req_q.value);
      end
      if (host_here && (host_req_q.op == SEM_OP_POST)) begin
        expected += SEM_SUM_W'(1'b1);
      end
      expected += posts_q[s] - waits_q[s];
      value_follows[s] = (SEM_SUM_W'(sem_value_o[s]) == expected)
                      && (sem_max_o[s] == ((host_here && (host_req_q.op == SEM_OP_WRITE))
                                           ? host_req_q.max : max_q[s]));
    end
  end

  `MXU_ASSUME(cmd_push_one_at_a_time, (push_pending_q == '0) || !push_valid_i)
  `MXU_ASSUME(cmd_push_cmd_held, !check_valid || (push_cmd_i == push_cmd_q))
  `MXU_ASSUME(cmd_done_held, (done_stalled_q & ~done_held) == '0)
  `MXU_ASSERT(cmd_push_answer_once, !(push_ack_o && push_refused_o))
  `MXU_ASSERT(cmd_push_answered, !push_answer_due_q || push_ack_o || push_refused_o)
  `MXU_ASSERT(cmd_decode_held, (decode_waiting_q & ~decode_held) == '0)
  `MXU_ASSERT(cmd_sem_value_follows, value_follows == '1)
  `MXU_ASSERT_KNOWN(cmd_engine_ctrl_known, {eng_cmd_ready_i, eng_done_valid_i, run_i})

  for (genvar e = 0; e < ENGINES; e++) begin : gen_engine_checks
    `MXU_ASSERT(cmd_start_in_order,
                !eng_cmd_start_o[e] || ((queued[e] != '0) && (eng_cmd_o[e] == oldest[e])))
    `MXU_ASSERT(cmd_start_needs_run, !eng_cmd_start_o[e] || (run_i && eng_cmd_ready_i[e]))
    `MXU_ASSERT(cmd_queue_count, queue_count_o[e] == queued[e])
    `MXU_ASSERT(cmd_sem_wait_at_value,
                !eng_sem_wait_o[e] || (eng_cmd_valid_o[e] && eng_cmd_ready_i[e] && run_i
                && !eng_cmd_start_o[e] && decoded_head[e].wait_en
                && (host_write_seen[decoded_head[e].wait_sem]
                || (waits_ahead[e] >= SEM_SUM_W'(sem_value_o[decoded_head[e].wait_sem])))))
  end
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
