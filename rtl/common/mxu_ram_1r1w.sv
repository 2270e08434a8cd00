`include "mxu_assert.svh"

module mxu_ram_1r1w #(
  parameter  int unsigned DEPTH  = 32,
  parameter  int unsigned WIDTH  = 4096,
  localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
  input  logic              clk_i,
  input  logic              rst_ni,
  input  logic              rd_en_i,
  input  logic [ADDR_W-1:0] rd_addr_i,
  output logic [ WIDTH-1:0] rd_data_o,
  input  logic              wr_en_i,
  input  logic [ADDR_W-1:0] wr_addr_i,
  input  logic [ WIDTH-1:0] wr_data_i
);

`ifdef MXU_ASAP7_MACROS
  localparam int unsigned MACRO_DEPTH = 64;
  localparam int unsigned MACRO_WIDTH = 64;
  localparam bit USE_MACROS = (DEPTH <= MACRO_DEPTH) && (WIDTH % MACRO_WIDTH == 0);
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  if (USE_MACROS) begin : g_macros
`ifdef MXU_ASAP7_MACROS
    localparam int unsigned MACRO_COLS = WIDTH / MACRO_WIDTH;
    localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);

    for (genvar c = 0; c < MACRO_COLS; c++) begin : g_col
      fakeregfile_64x64 u_macro (
        .rclk     (clk_i),
        .ren_in   (rd_en_i),
        .raddr_in (MACRO_ADDR_W'(rd_addr_i)),
        .rdata_out(rd_data_o[c*MACRO_WIDTH+:MACRO_WIDTH]),
        .wclk     (clk_i),
        .wen_in   (wr_en_i),
        .waddr_in (MACRO_ADDR_W'(wr_addr_i)),
        .wdata_in (wr_data_i[c*MACRO_WIDTH+:MACRO_WIDTH]),
        .wmask_in ({MACRO_WIDTH{1'b1}})
      );
    end
`endif
  end else begin : g_behavioral
    logic [WIDTH-1:0] mem_q     [DEPTH];
    logic [WIDTH-1:0] rd_data_q;

    always_ff @(posedge clk_i) begin
      if (wr_en_i) begin
        mem_q[wr_addr_i] <= wr_data_i;
      end
    end

    // return unknown bits on a read of the row written in the same cycle, because the macros
    // leave it undefined
    always_ff @(posedge clk_i) begin
      if (rd_en_i) begin
`ifndef SYNTHESIS
        if (wr_en_i && (wr_addr_i == rd_addr_i)) begin
          rd_data_q <= 'x;
        end else begin
          rd_data_q <= mem_q[rd_addr_i];
        end
`else
        rd_data_q <= mem_q[rd_addr_i];
`endif
      end
    end

    assign rd_data_o = rd_data_q;
  end

  `MXU_ASSERT_KNOWN(ram_1r1w_ctrl_known, {rd_en_i, wr_en_i})
  `MXU_ASSERT(ram_1r1w_raddr_range, rd_en_i |-> (32'(rd_addr_i) < DEPTH))
  `MXU_ASSERT(ram_1r1w_waddr_range, wr_en_i |-> (32'(wr_addr_i) < DEPTH))

endmodule
