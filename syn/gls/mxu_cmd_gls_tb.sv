`timescale 1ns / 1ps

module mxu_cmd_gls_tb;

  import mxu_pkg::*;

  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned CHECK_CYCLES = 16;
  localparam int unsigned SEM_MAX_RESET = 15;

  logic                                             clk;
  logic                                             rst_n;

  // inputs held idle
  logic                                             run;
  logic                                             push_valid;
  cmd_t                                             push_cmd;
  logic                                             sem_req_valid;
  sem_host_req_t                                    sem_req;
  logic          [    ENGINES-1:0]                  eng_cmd_ready;
  logic          [    ENGINES-1:0]                  eng_done_valid;
  done_t         [    ENGINES-1:0]                  eng_done;

  // control outputs
  logic                                             push_ack;
  logic                                             push_refused;
  refuse_e                                          push_reason;
  logic                                             sem_ack;
  logic                                             sem_refused;
  logic          [  SEM_COUNT-1:0][      SEM_W-1:0] sem_value;
  logic          [  SEM_COUNT-1:0][      SEM_W-1:0] sem_max;
  logic          [    ENGINES-1:0][CMD_COUNT_W-1:0] queue_count;
  logic          [    ENGINES-1:0][CMD_COUNT_W-1:0] queue_room;
  logic          [CMD_COUNT_W-1:0]                  pool_free;
  logic                                             queues_empty;
  logic          [    ENGINES-1:0]                  eng_cmd_valid;
  logic          [    ENGINES-1:0]                  eng_cmd_start;
  logic          [    ENGINES-1:0]                  eng_sem_wait;
  logic          [    ENGINES-1:0]                  eng_done_ready;
  logic          [    ENGINES-1:0]                  done_valid;
  done_t         [    ENGINES-1:0]                  done;

  // command payload read from the pool RAM, undefined until written, so not checked
  // verilator lint_off UNUSEDSIGNAL
  cmd_t          [    ENGINES-1:0]                  eng_cmd;
  // verilator lint_on UNUSEDSIGNAL

  mxu_cmd u_dut (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .run_i           (run),
    .push_valid_i    (push_valid),
    .push_cmd_i      (push_cmd),
    .push_ack_o      (push_ack),
    .push_refused_o  (push_refused),
    .push_reason_o   (push_reason),
    .sem_req_valid_i (sem_req_valid),
    .sem_req_i       (sem_req),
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
    .eng_cmd_ready_i (eng_cmd_ready),
    .eng_cmd_start_o (eng_cmd_start),
    .eng_sem_wait_o  (eng_sem_wait),
    .eng_done_valid_i(eng_done_valid),
    .eng_done_i      (eng_done),
    .eng_done_ready_o(eng_done_ready),
    .done_valid_o    (done_valid),
    .done_o          (done)
  );

  always #1.25 clk = !clk;

  int unsigned errors;

  // the value arrives zero-extended, so only its own bits can be unknown
  task automatic check_known(input string name, input logic [1023:0] value);
    if ($isunknown(value)) begin
      $display("ERROR %0t: %s has unknown bits (%h)", $time, name, value);
      errors++;
    end
  endtask

  task automatic check_control();
    check_known("push_ack_o", 1024'(push_ack));
    check_known("push_refused_o", 1024'(push_refused));
    check_known("push_reason_o", 1024'(push_reason));
    check_known("sem_ack_o", 1024'(sem_ack));
    check_known("sem_refused_o", 1024'(sem_refused));
    check_known("sem_value_o", 1024'(sem_value));
    check_known("sem_max_o", 1024'(sem_max));
    check_known("queue_count_o", 1024'(queue_count));
    check_known("queue_room_o", 1024'(queue_room));
    check_known("pool_free_o", 1024'(pool_free));
    check_known("queues_empty_o", 1024'(queues_empty));
    check_known("eng_cmd_valid_o", 1024'(eng_cmd_valid));
    check_known("eng_cmd_start_o", 1024'(eng_cmd_start));
    check_known("eng_sem_wait_o", 1024'(eng_sem_wait));
    check_known("eng_done_ready_o", 1024'(eng_done_ready));
    check_known("done_valid_o", 1024'(done_valid));
    check_known("done_o", 1024'(done));
  endtask

  task automatic check_value(input string name, input logic [31:0] observed,
                             input int unsigned expected);
    if (observed !== expected) begin
      $display("ERROR %0t: %s is %0d, expected %0d", $time, name, observed, expected);
      errors++;
    end
  endtask

  initial begin
    errors         = 0;
    clk            = 1'b0;
    rst_n          = 1'b1;
    run            = 1'b0;
    push_valid     = 1'b0;
    push_cmd       = '0;
    sem_req_valid  = 1'b0;
    sem_req        = '0;
    eng_cmd_ready  = '0;
    eng_done_valid = '0;
    eng_done       = '0;

    // the registers start unknown, otherwise this run proves nothing
    #0.5;
    if (!$isunknown({push_ack, sem_ack, queue_count, pool_free})) begin
      $display("ERROR: registered outputs are known before reset, the run did not start from X");
      errors++;
    end

    // reset in mid-cycle, released after a falling edge
    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    repeat (CHECK_CYCLES) begin
      @(negedge clk);
      check_control();
    end

    // reset values from the register map
    for (int s = 0; s < SEM_COUNT; s++) begin
      check_value($sformatf("sem_value_o[%0d]", s), 32'(sem_value[s]), 0);
      check_value($sformatf("sem_max_o[%0d]", s), 32'(sem_max[s]), SEM_MAX_RESET);
    end
    for (int e = 0; e < ENGINES; e++) begin
      check_value($sformatf("queue_count_o[%0d]", e), 32'(queue_count[e]), 0);
    end
    check_value("pool_free_o", 32'(pool_free), CMD_DEPTH);
    check_value("queues_empty_o", 32'(queues_empty), 1);
    check_value("eng_cmd_valid_o", 32'(eng_cmd_valid), 0);
    check_value("eng_cmd_start_o", 32'(eng_cmd_start), 0);

    if (errors == 0) begin
      $display("PASS: every control output of the mxu_cmd netlist is known after reset");
    end else begin
      $display("FAIL: %0d errors", errors);
    end
    $finish;
  end

endmodule
