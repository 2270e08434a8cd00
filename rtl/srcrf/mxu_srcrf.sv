`include "mxu_assert.svh"

module mxu_srcrf
  import mxu_pkg::*;
#(
  parameter int unsigned ROWS = 8,
  parameter int unsigned A_TILE_COUNT = A_TILES,
  parameter int unsigned ELEMENT_W = $bits(operand_t),
  localparam int unsigned TILE_W = $clog2(A_TILES),
  localparam int unsigned BLOCK_W = $clog2(B_BLOCKS),
  localparam int unsigned ROW_W = $clog2(KDIM)
) (
  input logic clk_i,
  input logic rst_ni,

  // unpacker writes and step handshake
  input  srf_wr_t [UNPACK_WR_ROWS-1:0] a_wr_i,
  input  srf_wr_t [UNPACK_WR_ROWS-1:0] b_wr_i,
  input  logic                         a_step_done_i,
  input  logic                         b_step_done_i,
  output logic                         a_free_o,
  output logic                         b_free_o,
  output logic                         a_free_next_o,
  output logic                         b_free_next_o,

  // math read and release
  input  logic                             rd_en_i,
  input  logic     [ TILE_W-1:0]           rd_a_tile_i,
  input  logic     [BLOCK_W-1:0]           rd_b_block_i,
  input  logic     [  ROW_W-1:0]           rd_a_row_i,
  output logic                             rd_ready_o,
  input  logic                             release_i,
  output operand_t [   KDIM-1:0][COLS-1:0] a_tile_o,
  output operand_t [   ROWS-1:0][COLS-1:0] b_block_o,
  output operand_t [   ROWS-1:0][COLS-1:0] a_elementwise_o
);

  localparam int unsigned BANK_W = $clog2(SRC_BANKS);
  localparam int unsigned OPERAND_W = $bits(operand_t);
  localparam int unsigned PORTS = UNPACK_WR_ROWS;
  localparam int unsigned PORT_W = $clog2(PORTS);
  localparam int unsigned WR_SLOT_W = $bits(a_wr_i[0].slot);
  localparam int unsigned INDEX_W = $bits(a_wr_i[0].index);

  if ((ROWS & (ROWS - 1)) != 0 || ROWS > KDIM) begin : g_rows_check
    $error("ROWS must be a power of two no larger than %0d", KDIM);
  end

  if (A_TILE_COUNT < 1 || A_TILE_COUNT > A_TILES) begin : g_tiles_check
    $error("A_TILE_COUNT must be between 1 and %0d", A_TILES);
  end

  if (ELEMENT_W < 1 || ELEMENT_W > OPERAND_W) begin : g_element_check
    $error("ELEMENT_W must be between 1 and %0d", OPERAND_W);
  end

  typedef logic [BANK_W-1:0] bank_t;

  // stored operand bits
  typedef logic [ELEMENT_W-1:0] element_t;

  // bank ownership
  logic  [SRC_BANKS-1:0] a_valid_d;
  logic  [SRC_BANKS-1:0] a_valid_q;
  logic  [SRC_BANKS-1:0] b_valid_d;
  logic  [SRC_BANKS-1:0] b_valid_q;
  bank_t                 a_wr_bank_q;
  bank_t                 b_wr_bank_q;
  bank_t                 rd_bank_q;

  always_comb begin
    a_valid_d = a_valid_q;
    b_valid_d = b_valid_q;
    if (release_i) begin
      a_valid_d[rd_bank_q] = 1'b0;
      b_valid_d[rd_bank_q] = 1'b0;
    end
    if (a_step_done_i) begin
      a_valid_d[a_wr_bank_q] = 1'b1;
    end
    if (b_step_done_i) begin
      b_valid_d[b_wr_bank_q] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_valid_q   <= '0;
      b_valid_q   <= '0;
      a_wr_bank_q <= '0;
      b_wr_bank_q <= '0;
      rd_bank_q   <= '0;
    end else begin
      a_valid_q <= a_valid_d;
      b_valid_q <= b_valid_d;
      if (a_step_done_i) begin
        a_wr_bank_q <= a_wr_bank_q + 1'b1;
      end
      if (b_step_done_i) begin
        b_wr_bank_q <= b_wr_bank_q + 1'b1;
      end
      if (release_i) begin
        rd_bank_q <= rd_bank_q + 1'b1;
      end
    end
  end

  assign a_free_o      = !a_valid_q[a_wr_bank_q];
  assign b_free_o      = !b_valid_q[b_wr_bank_q];

  // the region an unpacker moves to at its step_done pulse, read in the pulse's cycle
  assign a_free_next_o = !a_valid_q[a_wr_bank_q+1'b1];
  assign b_free_next_o = !b_valid_q[b_wr_bank_q+1'b1];
  assign rd_ready_o    = a_valid_q[rd_bank_q] && b_valid_q[rd_bank_q];

  // row k arrives only on port k mod PORTS and column j on port j mod PORTS, so each
  // element picks from two ports
  logic     [A_TILE_COUNT-1:0][KDIM-1:0]           a_row_we;
  logic     [A_TILE_COUNT-1:0][COLS-1:0]           a_col_we;
  logic     [A_TILE_COUNT-1:0][KDIM-1:0][COLS-1:0] a_we;
  element_t [        KDIM-1:0][COLS-1:0]           a_wdata;

  for (genvar t = 0; t < A_TILE_COUNT; t++) begin : g_a_tile
    localparam logic [WR_SLOT_W-1:0] TILE = WR_SLOT_W'(unsigned'(t));

    for (genvar k = 0; k < KDIM; k++) begin : g_row
      localparam int unsigned PORT = k % PORTS;

      assign a_row_we[t][k] = a_wr_i[PORT].valid && !a_wr_i[PORT].column
          && (a_wr_i[PORT].slot == TILE) && (a_wr_i[PORT].index == INDEX_W'(unsigned'(k)));
    end

    for (genvar j = 0; j < COLS; j++) begin : g_col
      localparam int unsigned PORT = j % PORTS;

      assign a_col_we[t][j] = a_wr_i[PORT].valid && a_wr_i[PORT].column
          && (a_wr_i[PORT].slot == TILE) && (a_wr_i[PORT].index == INDEX_W'(unsigned'(j)));
    end

    always_comb begin
      for (int unsigned k = 0; k < KDIM; k++) begin
        for (int unsigned j = 0; j < COLS; j++) begin
          a_we[t][k][j] = a_row_we[t][k] || a_col_we[t][j];
        end
      end
    end
  end

  for (genvar k = 0; k < KDIM; k++) begin : g_a_data
    for (genvar j = 0; j < COLS; j++) begin : g_col
      localparam int unsigned ROW_PORT = k % PORTS;
      localparam int unsigned COL_PORT = j % PORTS;

      assign a_wdata[k][j] = (a_wr_i[COL_PORT].valid && a_wr_i[COL_PORT].column) ?
          ELEMENT_W'(a_wr_i[COL_PORT].data[k]) : ELEMENT_W'(a_wr_i[ROW_PORT].data[j]);
    end
  end

  // B write decode
  logic     [B_BLOCKS-1:0][ROWS-1:0] b_we;
  element_t [    ROWS-1:0][COLS-1:0] b_wdata;

  for (genvar i = 0; i < ROWS; i++) begin : g_b_row
    localparam int unsigned PORT = i % PORTS;

    for (genvar b = 0; b < B_BLOCKS; b++) begin : g_block
      localparam logic [WR_SLOT_W-1:0] BLOCK = WR_SLOT_W'(unsigned'(b));

      assign b_we[b][i] = b_wr_i[PORT].valid && (b_wr_i[PORT].slot == BLOCK)
          && (b_wr_i[PORT].index == INDEX_W'(unsigned'(i)));
    end

    for (genvar j = 0; j < COLS; j++) begin : g_col
      assign b_wdata[i][j] = ELEMENT_W'(b_wr_i[PORT].data[j]);
    end
  end

  // operand banks
  element_t [SRC_BANKS-1:0][KDIM-1:0][COLS-1:0] bank_a_tile;
  element_t [SRC_BANKS-1:0][ROWS-1:0][COLS-1:0] bank_b_block;

  for (genvar g = 0; g < SRC_BANKS; g++) begin : g_bank
    logic                                        a_sel;
    logic                                        b_sel;
    logic [A_TILE_COUNT-1:0][KDIM-1:0][COLS-1:0] a_we_bank;
    logic [    B_BLOCKS-1:0][ROWS-1:0]           b_we_bank;

    assign a_sel = (a_wr_bank_q == bank_t'(g));
    assign b_sel = (b_wr_bank_q == bank_t'(g));

    always_comb begin
      for (int unsigned t = 0; t < A_TILE_COUNT; t++) begin
        for (int unsigned k = 0; k < KDIM; k++) begin
          a_we_bank[t][k] = a_we[t][k] & {COLS{a_sel}};
        end
      end
      for (int unsigned b = 0; b < B_BLOCKS; b++) begin
        b_we_bank[b] = b_we[b] & {ROWS{b_sel}};
      end
    end

    mxu_srcrf_bank #(
      .ROWS(ROWS),
      .A_TILE_COUNT(A_TILE_COUNT),
      .ELEMENT_W(ELEMENT_W)
    ) u_bank (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .a_we_i      (a_we_bank),
      .a_wdata_i   (a_wdata),
      .b_we_i      (b_we_bank),
      .b_wdata_i   (b_wdata),
      .rd_a_tile_i (rd_a_tile_i),
      .rd_b_block_i(rd_b_block_i),
      .a_tile_o    (bank_a_tile[g]),
      .b_block_o   (bank_b_block[g])
    );

    `MXU_ASSERT(srcrf_owned_a_kept, !(a_valid_q[g] && (|a_we_bank)))
    `MXU_ASSERT(srcrf_owned_b_kept, !(b_valid_q[g] && (|b_we_bank)))
  end

  // read port, registered
  element_t [ KDIM-1:0][COLS-1:0] a_tile_d;
  element_t [ ROWS-1:0][COLS-1:0] a_elementwise_d;
  logic     [ROW_W-1:0]           first_row;
  element_t [ KDIM-1:0][COLS-1:0] a_tile_q;
  element_t [ ROWS-1:0][COLS-1:0] b_block_q;
  element_t [ ROWS-1:0][COLS-1:0] a_elementwise_q;

  assign a_tile_d  = bank_a_tile[rd_bank_q];

  // element-wise rows start at a multiple of ROWS, so the low row bits are constant
  assign first_row = rd_a_row_i & ~ROW_W'(ROWS - 1);

  always_comb begin
    for (int unsigned i = 0; i < ROWS; i++) begin
      a_elementwise_d[i] = a_tile_d[first_row|ROW_W'(i)];
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_en_i) begin
      a_tile_q        <= a_tile_d;
      b_block_q       <= bank_b_block[rd_bank_q];
      a_elementwise_q <= a_elementwise_d;
    end
  end

  // upper bits read as zero
  always_comb begin
    for (int unsigned k = 0; k < KDIM; k++) begin
      for (int unsigned j = 0; j < COLS; j++) begin
        a_tile_o[k][j] = operand_t'(OPERAND_W'(a_tile_q[k][j]));
      end
    end
    for (int unsigned i = 0; i < ROWS; i++) begin
      for (int unsigned j = 0; j < COLS; j++) begin
        b_block_o[i][j]       = operand_t'(OPERAND_W'(b_block_q[i][j]));
        a_elementwise_o[i][j] = operand_t'(OPERAND_W'(a_elementwise_q[i][j]));
      end
    end
  end

  // write and read rules
  logic a_wr_any;
  logic b_wr_any;
  logic a_wr_rows;
  logic a_wr_columns;
  logic a_wr_bad;
  logic b_wr_bad;
  logic a_overlap;
  logic b_overlap;
  logic a_wr_port_bad;
  logic b_wr_port_bad;

  always_comb begin
    a_wr_any      = 1'b0;
    b_wr_any      = 1'b0;
    a_wr_rows     = 1'b0;
    a_wr_columns  = 1'b0;
    a_wr_bad      = 1'b0;
    b_wr_bad      = 1'b0;
    a_overlap     = 1'b0;
    b_overlap     = 1'b0;
    a_wr_port_bad = 1'b0;
    b_wr_port_bad = 1'b0;
    for (int unsigned p = 0; p < UNPACK_WR_ROWS; p++) begin
      a_wr_any |= a_wr_i[p].valid;
      b_wr_any |= b_wr_i[p].valid;
      a_wr_rows |= a_wr_i[p].valid && !a_wr_i[p].column;
      a_wr_columns |= a_wr_i[p].valid && a_wr_i[p].column;
      a_wr_port_bad |= a_wr_i[p].valid && (a_wr_i[p].index[PORT_W-1:0] != PORT_W'(p));
      b_wr_port_bad |= b_wr_i[p].valid && (b_wr_i[p].index[PORT_W-1:0] != PORT_W'(p));
      a_wr_bad |= a_wr_i[p].valid && (32'(a_wr_i[p].slot) >= A_TILE_COUNT);
      b_wr_bad |= b_wr_i[p].valid && (b_wr_i[p].column || (32'(b_wr_i[p].index) >= ROWS));
      for (int unsigned q = p + 1; q < UNPACK_WR_ROWS; q++) begin
        a_overlap |= a_wr_i[p].valid && a_wr_i[q].valid && (a_wr_i[p].slot == a_wr_i[q].slot)
                   && ((a_wr_i[p].column != a_wr_i[q].column) || (a_wr_i[p].index == a_wr_i[q].index));
        b_overlap |= b_wr_i[p].valid && b_wr_i[q].valid && (b_wr_i[p].slot == b_wr_i[q].slot)
                   && (b_wr_i[p].index == b_wr_i[q].index);
      end
    end
  end

  `MXU_ASSERT_KNOWN(srcrf_ctrl_known, {a_step_done_i, b_step_done_i, rd_en_i, release_i})
  `MXU_ASSERT_KNOWN(srcrf_wr_known, {a_wr_any, b_wr_any})
  `MXU_ASSERT(srcrf_a_write_owned, !a_wr_any || a_free_o)
  `MXU_ASSERT(srcrf_b_write_owned, !b_wr_any || b_free_o)
  `MXU_ASSERT(srcrf_a_step_free, !a_step_done_i || a_free_o)
  `MXU_ASSERT(srcrf_b_step_free, !b_step_done_i || b_free_o)
  `MXU_ASSERT(srcrf_a_write_port, !a_wr_port_bad)
  `MXU_ASSERT(srcrf_b_write_port, !b_wr_port_bad)
  `MXU_ASSERT(srcrf_a_write_range, !a_wr_bad)
  `MXU_ASSERT(srcrf_b_write_range, !b_wr_bad)
  `MXU_ASSERT(srcrf_a_write_once, !a_overlap)
  `MXU_ASSERT(srcrf_b_write_once, !b_overlap)

  // a cycle writes rows only or columns only, also across tiles, because every tile shares
  // the A data select
  `MXU_ASSERT(srcrf_a_write_one_kind, !(a_wr_rows && a_wr_columns))

  `MXU_ASSERT(srcrf_read_ready, !rd_en_i || rd_ready_o)
  `MXU_ASSERT(srcrf_release_ready, !release_i || rd_ready_o)
  `MXU_ASSERT_KNOWN(srcrf_read_known, rd_en_i ? {rd_a_tile_i, rd_b_block_i, rd_a_row_i} : '0)
  `MXU_ASSERT(srcrf_elementwise_row_aligned, !rd_en_i || ((rd_a_row_i & ROW_W'(ROWS - 1)) == '0))

  // only a build with fewer tiles than the select can name has a select out of range
  if (A_TILE_COUNT < (1 << TILE_W)) begin : g_tile_range
    `MXU_ASSERT(srcrf_read_tile_range, !rd_en_i || (32'(rd_a_tile_i) < A_TILE_COUNT))
  end

endmodule
