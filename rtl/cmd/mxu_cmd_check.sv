`include "mxu_assert.svh"

module mxu_cmd_check
  import mxu_pkg::*;
#(
  parameter int unsigned ROWS = 8
) (
  input  logic    clk_i,
  input  logic    rst_ni,
  input  logic    valid_i,
  input  cmd_t    cmd_i,
  output logic    valid_o,
  output refuse_e reason_o,
  output engine_e list_o
);

  localparam int unsigned SLOT_SUM_W = 5;
  localparam int unsigned ALIGN_W = $clog2(GRANULE_BYTES);
  localparam int unsigned ELW_SUBBLOCKS = (A_TILES * KDIM) / ROWS;
  localparam int unsigned PACK_COUNT_MAX = 32;
  localparam int unsigned PACK_INT8_N_MAX = 4;

  // verilator lint_off UNUSEDSIGNAL
  // command layouts
  cmd_head_t    head;
  dma_cmd_t     dma;
  unpack_cmd_t  unpack;
  math_cmd_t    math;
  pack_cmd_t    pack;

  unpack_spec_t unpack_spec;
  math_spec_t   math_spec;
  pack_spec_t   pack_spec;
  // verilator lint_on UNUSEDSIGNAL

  assign head        = cmd_i[31:0];
  assign dma         = cmd_i;
  assign unpack      = cmd_i;
  assign math        = cmd_i;
  assign pack        = cmd_i;
  assign unpack_spec = unpack.head.spec;
  assign math_spec   = math.head.spec;
  assign pack_spec   = pack.head.spec;

  // dma checks
  logic dma_count_bad;
  logic dma_align_bad;

  assign dma_count_bad = (dma.rows == '0) || (dma.row_bytes == '0);
  assign dma_align_bad = |{dma.axi_addr[ALIGN_W-1:0], dma.spad_addr[ALIGN_W-1:0],
                           dma.row_bytes[ALIGN_W-1:0], dma.axi_stride[ALIGN_W-1:0],
                           dma.spad_stride[ALIGN_W-1:0]};

  // unpack checks
  logic                  unpack_format_bad;
  logic                  unpack_count_bad;
  logic                  unpack_align_bad;
  logic [SLOT_SUM_W-1:0] unpack_slot_end;
  logic [SLOT_SUM_W-1:0] unpack_slot_limit;

  assign unpack_slot_end = SLOT_SUM_W'(unpack.first_slot) + SLOT_SUM_W'(unpack.count);
  assign unpack_slot_limit = unpack_spec.unit_b ? SLOT_SUM_W'(B_BLOCKS) : SLOT_SUM_W'(A_TILES);

  assign unpack_format_bad = (unpack_spec.in_fmt > IN_INT8)
                          || (unpack_spec.transpose && unpack_spec.unit_b);
  assign unpack_count_bad = (unpack.count == '0)
                         || (unpack_slot_end > unpack_slot_limit)
                         || (unpack.k_steps == '0);
  assign unpack_align_bad = |{unpack.spad_addr[ALIGN_W-1:0], unpack.row_stride[ALIGN_W-1:0],
                              unpack.slot_stride[ALIGN_W-1:0], unpack.step_stride[ALIGN_W-1:0],
                              unpack.scale_addr[ALIGN_W-1:0]};

  // math checks
  logic math_format_bad;
  logic math_count_bad;
  logic math_elementwise;
  logic math_add_sub;

  assign math_elementwise = (math_spec.op != MOP_MATMUL);
  assign math_add_sub     = (math_spec.op == MOP_ELWADD) || (math_spec.op == MOP_ELWSUB);

  always_comb begin
    case (math_spec.opnd_fmt)
      OPND_EXP8: math_format_bad = !(math_spec.acc_fmt inside {ACC_FP32, ACC_BF16});
      OPND_FP16: math_format_bad = !(math_spec.acc_fmt inside {ACC_FP32, ACC_FP16});
      OPND_INT8: math_format_bad = math_spec.acc_fmt != ACC_INT32;
      default:   math_format_bad = 1'b1;
    endcase
    if (math.stochastic && (math_spec.acc_fmt inside {ACC_FP32, ACC_INT32})) begin
      math_format_bad = 1'b1;
    end
  end

  assign math_count_bad = (math.passes == '0)
                       || (32'(math.passes) > MATH_PASSES_MAX)
                       || (math_add_sub && (math.passes != 3'd1))
                       || ((math_spec.opnd_fmt == OPND_INT8) && (math.passes != 3'd1))
                       || (math.m_count == '0)
                       || (32'(math.m_count) > MATH_M_MAX)
                       || (math.n_count == '0)
                       || (32'(math.n_count) > MATH_N_MAX)
                       || (math_elementwise && (math.n_count != 3'd1))
                       || (math.k_steps == '0)
                       || (!math_elementwise && (32'(math.a_base) >= A_TILES))
                       || (math_elementwise && (32'(math.a_base) >= ELW_SUBBLOCKS));

  // pack checks
  logic pack_format_bad;
  logic pack_count_bad;
  logic pack_align_bad;

  always_comb begin
    if (pack_spec.slot_fmt == ACC_INT32) begin
      pack_format_bad = !(pack_spec.out_fmt inside {OUT_INT32, OUT_FP32, OUT_INT8});
    end else begin
      pack_format_bad = !(pack_spec.out_fmt inside {OUT_FP32, OUT_BF16, OUT_FP16,
                                                   OUT_FP8_E4M3, OUT_FP8_E5M2});
    end
    if (pack_spec.stochastic && (pack_spec.out_fmt inside {OUT_INT8, OUT_INT32})) begin
      pack_format_bad = 1'b1;
    end
  end

  assign pack_count_bad = (pack.m_count == '0)
                       || (32'(pack.m_count) > PACK_COUNT_MAX)
                       || (pack.n_count == '0)
                       || (32'(pack.n_count) > PACK_COUNT_MAX)
                       || ((pack_spec.out_fmt == OUT_INT8) && (32'(pack.n_count) > PACK_INT8_N_MAX));
  assign pack_align_bad = |{pack.spad_addr[ALIGN_W-1:0], pack.row_stride[ALIGN_W-1:0],
                            pack.scale_addr[ALIGN_W-1:0]};

  // first failing class wins
  refuse_e reason;
  engine_e list;
  logic    format_bad;
  logic    count_bad;
  logic    align_bad;
  logic    opcode_bad;

  always_comb begin
    opcode_bad = 1'b0;
    format_bad = 1'b0;
    count_bad  = 1'b0;
    align_bad  = 1'b0;
    list       = ENG_DMA;
    case (head.opcode)
      OPC_DMA: begin
        count_bad = dma_count_bad;
        align_bad = dma_align_bad;
        list      = ENG_DMA;
      end
      OPC_UNPACK: begin
        format_bad = unpack_format_bad;
        count_bad  = unpack_count_bad;
        align_bad  = unpack_align_bad;
        list       = unpack_spec.unit_b ? ENG_UNPACK_B : ENG_UNPACK_A;
      end
      OPC_MATH: begin
        format_bad = math_format_bad;
        count_bad  = math_count_bad;
        list       = ENG_MATH;
      end
      OPC_PACK: begin
        format_bad = pack_format_bad;
        count_bad  = pack_count_bad;
        align_bad  = pack_align_bad;
        list       = ENG_PACK;
      end
      default: begin
        opcode_bad = 1'b1;
      end
    endcase
  end

  always_comb begin
    if (opcode_bad) begin
      reason = REFUSE_OPCODE;
    end else if (format_bad) begin
      reason = REFUSE_FORMAT;
    end else if (count_bad) begin
      reason = REFUSE_COUNT;
    end else if (align_bad) begin
      reason = REFUSE_ALIGN;
    end else begin
      reason = REFUSE_NONE;
    end
  end

  // result register
  logic    valid_q;
  refuse_e reason_q;
  engine_e list_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q  <= 1'b0;
      reason_q <= REFUSE_NONE;
      list_q   <= ENG_DMA;
    end else begin
      valid_q <= valid_i;
      if (valid_i) begin
        reason_q <= reason;
        list_q   <= list;
      end
    end
  end

  assign valid_o  = valid_q;
  assign reason_o = reason_q;
  assign list_o   = list_q;

`ifndef SYNTHESIS
  // disable iff reads rst_ni as a synchronous signal in the lint model only
  // verilator lint_off SYNCASYNCNET
  `MXU_ASSERT_KNOWN(cmd_check_valid_known, valid_i)
  `MXU_ASSERT(cmd_check_opcode_known, valid_i |-> !$isunknown(head.opcode))
  // verilator lint_on SYNCASYNCNET
`endif

  if ((KDIM % ROWS) != 0) begin : gen_rows_check
    $error("ROWS must divide %0d", KDIM);
  end

endmodule
