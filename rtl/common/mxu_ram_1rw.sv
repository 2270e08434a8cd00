`include "mxu_assert.svh"

module mxu_ram_1rw #(
  parameter  int unsigned DEPTH  = 1024,
  parameter  int unsigned WIDTH  = 128,
  localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
  input  logic              clk_i,
  input  logic              rst_ni,
  input  logic              req_i,
  input  logic              we_i,
  input  logic [ADDR_W-1:0] addr_i,
  input  logic [ WIDTH-1:0] wdata_i,
  output logic [ WIDTH-1:0] rdata_o
);

`ifdef MXU_ASAP7_MACROS
  localparam int unsigned MACRO_DEPTH = 256;
  localparam int unsigned MACRO_WIDTH = 128;
  localparam bit USE_MACROS = (DEPTH % MACRO_DEPTH == 0) && (WIDTH % MACRO_WIDTH == 0);
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  if (USE_MACROS) begin : g_macros
`ifdef MXU_ASAP7_MACROS
    localparam int unsigned MACRO_ROWS = DEPTH / MACRO_DEPTH;
    localparam int unsigned MACRO_COLS = WIDTH / MACRO_WIDTH;
    localparam int unsigned SEL_W = (MACRO_ROWS > 1) ? $clog2(MACRO_ROWS) : 1;

    logic [MACRO_ROWS-1:0][WIDTH-1:0] row_rdata;
    logic [     SEL_W-1:0]            sel_d;
    logic [     SEL_W-1:0]            sel_q;

    assign sel_d = (MACRO_ROWS > 1) ? SEL_W'(addr_i >> $clog2(MACRO_DEPTH)) : '0;

    for (genvar r = 0; r < MACRO_ROWS; r++) begin : g_row
      for (genvar c = 0; c < MACRO_COLS; c++) begin : g_col
        fakeram_256x128 u_macro (
          .clk    (clk_i),
          .ce_in  (req_i && (sel_d == SEL_W'(r))),
          .we_in  (we_i),
          .addr_in(addr_i[$clog2(MACRO_DEPTH)-1:0]),
          .wd_in  (wdata_i[c*MACRO_WIDTH+:MACRO_WIDTH]),
          .rd_out (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        sel_q <= '0;
      end else if (req_i && !we_i) begin
        sel_q <= sel_d;
      end
    end

    assign rdata_o = row_rdata[sel_q];
`endif
  end else begin : g_behavioral
    logic [WIDTH-1:0] mem_q   [DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (req_i) begin
        if (we_i) begin
          mem_q[addr_i] <= wdata_i;
        end else begin
          rdata_q <= mem_q[addr_i];
        end
      end
    end

    assign rdata_o = rdata_q;
  end

  `MXU_ASSERT_KNOWN(ram_1rw_ctrl_known, {req_i, we_i})
  `MXU_ASSERT(ram_1rw_addr_known, req_i |-> !$isunknown(addr_i))
  `MXU_ASSERT(ram_1rw_addr_range, req_i |-> (32'(addr_i) < DEPTH))

endmodule
