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

  // handshakes and the no-lost-post rule
  logic [ENGINES-1:0] post_accepted;
  logic [ENGINES-1:0] done_held;
  logic [ENGINES-1:0] decode_held;

  assign post_accepted = done_valid_o & post_req;

  always_comb begin
    for (int unsigned e = 0; e < ENGINES; e++) begin
      done_held[e]   = eng_done_valid_i[e] && (eng_done_i[e] == done_q[e]);
      decode_held[e] = dec_valid[e] && (dec_cmd[e] == dec_cmd_q[e]);
    end
  end

  `MXU_ASSUME(cmd_push_one_at_a_time, (push_pending_q == '0) || !push_valid_i)
  `MXU_ASSUME(cmd_push_cmd_held, !check_valid || (push_cmd_i == push_cmd_q))
  `MXU_ASSUME(cmd_done_held, (done_stalled_q & ~done_held) == '0)
  `MXU_ASSERT(cmd_push_answer_once, !(push_ack_o && push_refused_o))
  `MXU_ASSERT(cmd_push_answered, !push_answer_due_q || push_ack_o || push_refused_o)
  `MXU_ASSERT(cmd_start_rule, (start & ~(dec_valid & eng_cmd_ready_i)) == '0)
  `MXU_ASSERT(cmd_start_needs_run, (start == '0) || run_i)
  `MXU_ASSERT(cmd_no_lost_post, (post_accepted & ~post_gnt) == '0)
  `MXU_ASSERT(cmd_no_double_post, (post_gnt & ~post_accepted) == '0)
  `MXU_ASSERT(cmd_sem_wait_no_start, (eng_sem_wait_o & start) == '0)
  `MXU_ASSERT(cmd_decode_held, (decode_waiting_q & ~decode_held) == '0)
  `MXU_ASSERT_KNOWN(cmd_engine_ctrl_known, {eng_cmd_ready_i, eng_done_valid_i, run_i})
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
