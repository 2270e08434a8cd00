`include "mxu_assert.svh"

module mxu_cover
  import mxu_pkg::*;
(
  input logic clk_i,
  // the external reset, sampled on the clock to find where each reset falls
  // verilator lint_off SYNCASYNCNET
  input logic rst_ni,
  // verilator lint_on SYNCASYNCNET
  input logic rst_sync_ni,

  input logic [ENGINES-1:0] eng_cmd_start_i,
  input cmd_t [ENGINES-1:0] eng_cmd_i,
  input logic [ENGINES-1:0] eng_busy_i,
  input logic [ENGINES-1:0] eng_sem_wait_i,
  input logic               axi_idle_i,
  input logic               run_i,

  input logic    push_refused_i,
  input refuse_e push_reason_i,

  input logic [SEM_COUNT-1:0][SEM_W-1:0] sem_value_i,
  input logic [SEM_COUNT-1:0][SEM_W-1:0] sem_max_i,

  input logic spad_conflict_i,
  input logic dma_page_split_i,

  input logic   [DMA_GRANULES-1:0] dma_spad_valid_i,
  input logic                      dma_spad_we_i,
  input gaddr_t [DMA_GRANULES-1:0] dma_spad_addr_i,
  input logic   [DMA_GRANULES-1:0] dma_spad_gnt_i,

  input logic      axi_rvalid_i,
  input logic      axi_rready_i,
  input axi_resp_e axi_rresp_i,
  input logic      axi_bvalid_i,
  input logic      axi_bready_i,
  input axi_resp_e axi_bresp_i,

  input logic              math_issue_i,
  input math_issue_t       math_issue_cmd_i,
  input logic              dst_read_i,
  input logic        [2:0] dst_dist_i,
  input logic              acc_read_i
);

  // command fields at the start
  logic         unpack_start;
  in_fmt_e      unpack_fmt;
  unpack_cmd_t  unpack_a_cmd;
  unpack_cmd_t  unpack_b_cmd;
  unpack_spec_t unpack_a_spec;
  unpack_spec_t unpack_b_spec;
  math_cmd_t    math_cmd;
  math_spec_t   math_spec;
  logic         math_start;

  assign unpack_a_cmd = unpack_cmd_t'(eng_cmd_i[ENG_UNPACK_A]);
  assign unpack_b_cmd = unpack_cmd_t'(eng_cmd_i[ENG_UNPACK_B]);
  assign unpack_a_spec = unpack_spec_t'(unpack_a_cmd.head.spec);
  assign unpack_b_spec = unpack_spec_t'(unpack_b_cmd.head.spec);
  assign unpack_start = eng_cmd_start_i[ENG_UNPACK_A] || eng_cmd_start_i[ENG_UNPACK_B];
  assign unpack_fmt = eng_cmd_start_i[ENG_UNPACK_A] ? unpack_a_spec.in_fmt : unpack_b_spec.in_fmt;
  assign math_cmd = math_cmd_t'(eng_cmd_i[ENG_MATH]);
  assign math_spec = math_spec_t'(math_cmd.head.spec);
  assign math_start = eng_cmd_start_i[ENG_MATH];

  // formats, passes and operations
  `MXU_COVER(cov_in_bf16, unpack_start && (unpack_fmt == IN_BF16))
  `MXU_COVER(cov_in_fp16, unpack_start && (unpack_fmt == IN_FP16))
  `MXU_COVER(cov_in_fp32, unpack_start && (unpack_fmt == IN_FP32))
  `MXU_COVER(cov_in_fp8_e4m3, unpack_start && (unpack_fmt == IN_FP8_E4M3))
  `MXU_COVER(cov_in_fp8_e5m2, unpack_start && (unpack_fmt == IN_FP8_E5M2))
  `MXU_COVER(cov_in_int8, unpack_start && (unpack_fmt == IN_INT8))

  `MXU_COVER(cov_passes_1, math_start && (math_cmd.passes == 3'd1))
  `MXU_COVER(cov_passes_2, math_start && (math_cmd.passes == 3'd2))
  `MXU_COVER(cov_passes_3, math_start && (math_cmd.passes == 3'd3))
  `MXU_COVER(cov_passes_4, math_start && (math_cmd.passes == 3'd4))

  `MXU_COVER(cov_op_matmul, math_start && (math_spec.op == MOP_MATMUL))
  `MXU_COVER(cov_op_elwmul, math_start && (math_spec.op == MOP_ELWMUL))
  `MXU_COVER(cov_op_elwadd, math_start && (math_spec.op == MOP_ELWADD))
  `MXU_COVER(cov_op_elwsub, math_start && (math_spec.op == MOP_ELWSUB))

  `MXU_COVER(cov_acc_fp32, math_start && (math_spec.acc_fmt == ACC_FP32))
  `MXU_COVER(cov_acc_bf16, math_start && (math_spec.acc_fmt == ACC_BF16))
  `MXU_COVER(cov_acc_fp16, math_start && (math_spec.acc_fmt == ACC_FP16))
  `MXU_COVER(cov_acc_int32, math_start && (math_spec.acc_fmt == ACC_INT32))

  // accumulator source of an instruction that reads its block, at stage a
  `MXU_COVER(cov_fwd_distance_1, dst_read_i && (dst_dist_i == 3'd1))
  `MXU_COVER(cov_fwd_distance_2, dst_read_i && (dst_dist_i == 3'd2))
  `MXU_COVER(cov_fwd_distance_3, dst_read_i && (dst_dist_i == 3'd3))
  `MXU_COVER(cov_fwd_distance_4, dst_read_i && (dst_dist_i == 3'd4))
  `MXU_COVER(cov_fwd_ram, acc_read_i)

  // issued instructions by operation, accumulator format and rounding mode
  logic issue_nearest;
  logic issue_stochastic;
  logic issue_matmul;
  logic issue_elwmul;
  logic issue_elwadd;
  logic issue_elwsub;
  logic issue_fp32;
  logic issue_bf16;
  logic issue_fp16;
  logic issue_int32;

  assign issue_nearest    = math_issue_cmd_i.valid && !math_issue_cmd_i.stochastic;
  assign issue_stochastic = math_issue_cmd_i.valid && math_issue_cmd_i.stochastic;
  assign issue_matmul     = math_issue_cmd_i.op == MOP_MATMUL;
  assign issue_elwmul     = math_issue_cmd_i.op == MOP_ELWMUL;
  assign issue_elwadd     = math_issue_cmd_i.op == MOP_ELWADD;
  assign issue_elwsub     = math_issue_cmd_i.op == MOP_ELWSUB;
  assign issue_fp32       = math_issue_cmd_i.acc_fmt == ACC_FP32;
  assign issue_bf16       = math_issue_cmd_i.acc_fmt == ACC_BF16;
  assign issue_fp16       = math_issue_cmd_i.acc_fmt == ACC_FP16;
  assign issue_int32      = math_issue_cmd_i.acc_fmt == ACC_INT32;

  `MXU_COVER(cov_rn_matmul_fp32, issue_nearest && issue_matmul && issue_fp32)
  `MXU_COVER(cov_rn_matmul_bf16, issue_nearest && issue_matmul && issue_bf16)
  `MXU_COVER(cov_rn_matmul_fp16, issue_nearest && issue_matmul && issue_fp16)
  `MXU_COVER(cov_rn_matmul_int32, issue_nearest && issue_matmul && issue_int32)
  `MXU_COVER(cov_rn_elwmul_fp32, issue_nearest && issue_elwmul && issue_fp32)
  `MXU_COVER(cov_rn_elwmul_bf16, issue_nearest && issue_elwmul && issue_bf16)
  `MXU_COVER(cov_rn_elwmul_fp16, issue_nearest && issue_elwmul && issue_fp16)
  `MXU_COVER(cov_rn_elwmul_int32, issue_nearest && issue_elwmul && issue_int32)
  `MXU_COVER(cov_rn_elwadd_fp32, issue_nearest && issue_elwadd && issue_fp32)
  `MXU_COVER(cov_rn_elwadd_bf16, issue_nearest && issue_elwadd && issue_bf16)
  `MXU_COVER(cov_rn_elwadd_fp16, issue_nearest && issue_elwadd && issue_fp16)
  `MXU_COVER(cov_rn_elwadd_int32, issue_nearest && issue_elwadd && issue_int32)
  `MXU_COVER(cov_rn_elwsub_fp32, issue_nearest && issue_elwsub && issue_fp32)
  `MXU_COVER(cov_rn_elwsub_bf16, issue_nearest && issue_elwsub && issue_bf16)
  `MXU_COVER(cov_rn_elwsub_fp16, issue_nearest && issue_elwsub && issue_fp16)
  `MXU_COVER(cov_rn_elwsub_int32, issue_nearest && issue_elwsub && issue_int32)
  `MXU_COVER(cov_sr_matmul_bf16, issue_stochastic && issue_matmul && issue_bf16)
  `MXU_COVER(cov_sr_matmul_fp16, issue_stochastic && issue_matmul && issue_fp16)
  `MXU_COVER(cov_sr_elwmul_bf16, issue_stochastic && issue_elwmul && issue_bf16)
  `MXU_COVER(cov_sr_elwmul_fp16, issue_stochastic && issue_elwmul && issue_fp16)
  `MXU_COVER(cov_sr_elwadd_bf16, issue_stochastic && issue_elwadd && issue_bf16)
  `MXU_COVER(cov_sr_elwadd_fp16, issue_stochastic && issue_elwadd && issue_fp16)
  `MXU_COVER(cov_sr_elwsub_bf16, issue_stochastic && issue_elwsub && issue_bf16)
  `MXU_COVER(cov_sr_elwsub_fp16, issue_stochastic && issue_elwsub && issue_fp16)

  // a reseed issued while instructions ahead of it are still in the math pipeline
  localparam int unsigned ISSUE_TO_WRITE = 9;

  logic [ISSUE_TO_WRITE-1:0] issued_recent_q;
  logic                      issue_reseed;

  always_ff @(posedge clk_i or negedge rst_sync_ni) begin
    if (!rst_sync_ni) begin
      issued_recent_q <= '0;
    end else begin
      issued_recent_q <= {issued_recent_q[ISSUE_TO_WRITE-2:0], math_issue_cmd_i.valid};
    end
  end

  assign issue_reseed = math_issue_cmd_i.valid && math_issue_cmd_i.reseed.load;

  `MXU_COVER(cov_sr_reseed_in_flight, issue_reseed && (issued_recent_q != '0))
  `MXU_COVER(cov_sr_reseed_nearest, issue_reseed && !math_issue_cmd_i.stochastic)

  // stochastic packs of every conversion pair that push validation accepts
  pack_cmd_t  pack_cmd;
  pack_spec_t pack_spec;
  logic       pack_stochastic;
  logic       pack_from_fp32;
  logic       pack_from_bf16;
  logic       pack_from_fp16;
  logic       pack_from_int32;
  logic       pack_to_fp32;
  logic       pack_to_bf16;
  logic       pack_to_fp16;
  logic       pack_to_e4m3;
  logic       pack_to_e5m2;

  assign pack_cmd        = pack_cmd_t'(eng_cmd_i[ENG_PACK]);
  assign pack_spec       = pack_spec_t'(pack_cmd.head.spec);
  assign pack_stochastic = eng_cmd_start_i[ENG_PACK] && pack_spec.stochastic;
  assign pack_from_fp32  = pack_spec.slot_fmt == ACC_FP32;
  assign pack_from_bf16  = pack_spec.slot_fmt == ACC_BF16;
  assign pack_from_fp16  = pack_spec.slot_fmt == ACC_FP16;
  assign pack_from_int32 = pack_spec.slot_fmt == ACC_INT32;
  assign pack_to_fp32    = pack_spec.out_fmt == OUT_FP32;
  assign pack_to_bf16    = pack_spec.out_fmt == OUT_BF16;
  assign pack_to_fp16    = pack_spec.out_fmt == OUT_FP16;
  assign pack_to_e4m3    = pack_spec.out_fmt == OUT_FP8_E4M3;
  assign pack_to_e5m2    = pack_spec.out_fmt == OUT_FP8_E5M2;

  `MXU_COVER(cov_sr_pack_fp32_fp32, pack_stochastic && pack_from_fp32 && pack_to_fp32)
  `MXU_COVER(cov_sr_pack_fp32_bf16, pack_stochastic && pack_from_fp32 && pack_to_bf16)
  `MXU_COVER(cov_sr_pack_fp32_fp16, pack_stochastic && pack_from_fp32 && pack_to_fp16)
  `MXU_COVER(cov_sr_pack_fp32_e4m3, pack_stochastic && pack_from_fp32 && pack_to_e4m3)
  `MXU_COVER(cov_sr_pack_fp32_e5m2, pack_stochastic && pack_from_fp32 && pack_to_e5m2)
  `MXU_COVER(cov_sr_pack_bf16_bf16, pack_stochastic && pack_from_bf16 && pack_to_bf16)
  `MXU_COVER(cov_sr_pack_bf16_fp32, pack_stochastic && pack_from_bf16 && pack_to_fp32)
  `MXU_COVER(cov_sr_pack_bf16_fp16, pack_stochastic && pack_from_bf16 && pack_to_fp16)
  `MXU_COVER(cov_sr_pack_bf16_e4m3, pack_stochastic && pack_from_bf16 && pack_to_e4m3)
  `MXU_COVER(cov_sr_pack_bf16_e5m2, pack_stochastic && pack_from_bf16 && pack_to_e5m2)
  `MXU_COVER(cov_sr_pack_fp16_fp16, pack_stochastic && pack_from_fp16 && pack_to_fp16)
  `MXU_COVER(cov_sr_pack_fp16_fp32, pack_stochastic && pack_from_fp16 && pack_to_fp32)
  `MXU_COVER(cov_sr_pack_fp16_bf16, pack_stochastic && pack_from_fp16 && pack_to_bf16)
  `MXU_COVER(cov_sr_pack_fp16_e4m3, pack_stochastic && pack_from_fp16 && pack_to_e4m3)
  `MXU_COVER(cov_sr_pack_fp16_e5m2, pack_stochastic && pack_from_fp16 && pack_to_e5m2)
  `MXU_COVER(cov_sr_pack_int32_fp32, pack_stochastic && pack_from_int32 && pack_to_fp32)

  // command store and semaphores
  `MXU_COVER(cov_pool_full, push_refused_i && (push_reason_i == REFUSE_FULL))
  `MXU_COVER(cov_list_reserve, push_refused_i && (push_reason_i == REFUSE_LIST_FULL))

  logic sem_at_max;

  always_comb begin
    sem_at_max = 1'b0;
    for (int unsigned s = 0; s < SEM_COUNT; s++) begin
      sem_at_max |= (sem_max_i[s] != '0) && (sem_value_i[s] == sem_max_i[s]);
    end
  end

  `MXU_COVER(cov_sem_wait_at_zero, eng_sem_wait_i != '0)
  `MXU_COVER(cov_sem_at_max, sem_at_max)

  // scratchpad and dma
  `MXU_COVER(cov_spad_bank_conflict, spad_conflict_i)
  `MXU_COVER(cov_dma_page_split, dma_page_split_i)
  `MXU_COVER(cov_dma_rd_slverr, axi_rvalid_i && axi_rready_i && (axi_rresp_i == AXI_RESP_SLVERR))
  `MXU_COVER(cov_dma_rd_decerr, axi_rvalid_i && axi_rready_i && (axi_rresp_i == AXI_RESP_DECERR))
  `MXU_COVER(cov_dma_wr_slverr, axi_bvalid_i && axi_bready_i && (axi_bresp_i == AXI_RESP_SLVERR))
  `MXU_COVER(cov_dma_wr_decerr, axi_bvalid_i && axi_bready_i && (axi_bresp_i == AXI_RESP_DECERR))

  // a dma beat keeps the scratchpad requester until all its granules are granted
  logic [DMA_GRANULES-1:0]            dma_spad_waiting;
  logic [DMA_GRANULES-1:0][GADDR_W:0] dma_spad_access;

  for (genvar g = 0; g < DMA_GRANULES; g++) begin : g_dma_held
    assign dma_spad_waiting[g] = dma_spad_valid_i[g] && !dma_spad_gnt_i[g];
    assign dma_spad_access[g]  = {dma_spad_we_i, dma_spad_addr_i[g]};

    `MXU_ASSERT(dma_spad_granule_held,
                dma_spad_waiting[g] |=> dma_spad_valid_i[g] && $stable(dma_spad_access[g]))
  end

  // resets, told apart by the state in the cycle before the reset fell; these flags must
  // live through the reset, so they start from initial values instead
  // verilator lint_off PROCASSINIT
  logic reset_q = 1'b0;
  logic busy_q = 1'b0;
  logic quiet_q = 1'b0;
  logic traffic_q = 1'b0;
  // verilator lint_on PROCASSINIT

  always_ff @(posedge clk_i) begin
    reset_q <= rst_ni;
    busy_q  <= rst_sync_ni && ((eng_busy_i != '0) || !axi_idle_i);
    quiet_q <= rst_sync_ni && !run_i && !eng_busy_i[ENG_DMA] && axi_idle_i;
    if (!rst_sync_ni) begin
      traffic_q <= 1'b0;
    end else if (eng_cmd_start_i != '0) begin
      traffic_q <= 1'b1;
    end
  end

  cov_reset_mid_traffic :
  cover property (@(posedge clk_i) reset_q && !rst_ni && busy_q);
  cov_reset_after_drain :
  cover property (@(posedge clk_i) reset_q && !rst_ni && quiet_q && traffic_q);

  // span of issue for the strict utilization figure, read by the testbench
  logic [31:0] cycle_q;
  logic [31:0] issued_q;
  logic [31:0] first_issue_q;
  logic [31:0] last_issue_q;

  always_ff @(posedge clk_i or negedge rst_sync_ni) begin
    if (!rst_sync_ni) begin
      cycle_q       <= '0;
      issued_q      <= '0;
      first_issue_q <= '0;
      last_issue_q  <= '0;
    end else begin
      cycle_q <= cycle_q + 32'd1;
      if (math_issue_i) begin
        issued_q     <= issued_q + 32'd1;
        last_issue_q <= cycle_q;
        if (issued_q == '0) begin
          first_issue_q <= cycle_q;
        end
      end
    end
  end

endmodule

bind mxu_top mxu_cover u_cover (
  .clk_i(clk_i),
  .rst_ni(rst_ni),
  .rst_sync_ni(rst_n),
  .eng_cmd_start_i(eng_cmd_start),
  .eng_cmd_i(eng_cmd),
  .eng_busy_i(eng_busy),
  .eng_sem_wait_i(eng_sem_wait),
  .axi_idle_i(axi_idle),
  .run_i(run),
  .push_refused_i(push_refused),
  .push_reason_i(push_reason),
  .sem_value_i(sem_value),
  .sem_max_i(sem_max),
  .spad_conflict_i(spad_conflict),
  .dma_page_split_i(
      (u_dma.u_rd_split.emit && !u_dma.u_rd_split.row_end
       && u_dma.u_rd_split.page_sum[mxu_dma_pkg::DMA_PAGE_W])
      || (u_dma.u_wr_split.emit && !u_dma.u_wr_split.row_end
          && u_dma.u_wr_split.page_sum[mxu_dma_pkg::DMA_PAGE_W])),
  .dma_spad_valid_i(dma_spad_valid),
  .dma_spad_we_i(dma_spad_we),
  .dma_spad_addr_i(dma_spad_addr),
  .dma_spad_gnt_i(dma_spad_gnt),
  .axi_rvalid_i(m_axi_rvalid_i),
  .axi_rready_i(m_axi_rready_o),
  .axi_rresp_i(axi_resp_e'(m_axi_rresp_i)),
  .axi_bvalid_i(m_axi_bvalid_i),
  .axi_bready_i(m_axi_bready_o),
  .axi_bresp_i(axi_resp_e'(m_axi_bresp_i)),
  .math_issue_i(math_perf.issue),
  .math_issue_cmd_i(issue),
  .dst_read_i(u_math_array.dst_read),
  .dst_dist_i(u_math_array.dst_dist),
  .acc_read_i(math_acc_rd.valid)
);
