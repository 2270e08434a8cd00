module mxu_srcrf_fv
  import mxu_pkg::*;
#(
  parameter int unsigned ROWS = 1
) (
  input logic                         clk_i,
  input logic                         rst_ni,
  input srf_wr_t [UNPACK_WR_ROWS-1:0] a_wr_i,
  input srf_wr_t [UNPACK_WR_ROWS-1:0] b_wr_i,
  input logic                         a_step_done_i,
  input logic                         b_step_done_i,
  input logic                         rd_en_i,
  input logic    [               1:0] rd_a_tile_i,
  input logic    [               2:0] rd_b_block_i,
  input logic    [               3:0] rd_a_row_i,
  input logic                         release_i
);

  logic                          a_free;
  logic                          b_free;
  logic                          rd_ready;
  operand_t [KDIM-1:0][COLS-1:0] a_tile;
  operand_t [ROWS-1:0][COLS-1:0] b_block;
  operand_t [ROWS-1:0][COLS-1:0] a_elementwise;

  mxu_srcrf #(
    .ROWS(ROWS)
  ) u_dut (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .a_wr_i         (a_wr_i),
    .b_wr_i         (b_wr_i),
    .a_step_done_i  (a_step_done_i),
    .b_step_done_i  (b_step_done_i),
    .a_free_o       (a_free),
    .b_free_o       (b_free),
    .rd_en_i        (rd_en_i),
    .rd_a_tile_i    (rd_a_tile_i),
    .rd_b_block_i   (rd_b_block_i),
    .rd_a_row_i     (rd_a_row_i),
    .rd_ready_o     (rd_ready),
    .release_i      (release_i),
    .a_tile_o       (a_tile),
    .b_block_o      (b_block),
    .a_elementwise_o(a_elementwise)
  );

  // reset in the first cycle only
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !init_q);
  end

  // unpackers and math keep only their handshakes, so an unpacker writes and ends a step only
  // while its region is free and math reads and releases only a ready bank
  always_comb begin
    for (int unsigned p = 0; p < UNPACK_WR_ROWS; p++) begin
      if (a_wr_i[p].valid) begin
        assume (a_free);
        assume (a_wr_i[p].slot < 3'(A_TILES));
        assume (a_wr_i[p].index[2:0] == 3'(p));
      end
      if (b_wr_i[p].valid) begin
        assume (b_free);
        assume (!b_wr_i[p].column && (32'(b_wr_i[p].index) < ROWS));
        assume (b_wr_i[p].index[2:0] == 3'(p));
      end
      for (int unsigned q = p + 1; q < UNPACK_WR_ROWS; q++) begin
        if (a_wr_i[p].valid && a_wr_i[q].valid) begin
          assume (a_wr_i[p].column == a_wr_i[q].column);
        end
        if (a_wr_i[p].valid && a_wr_i[q].valid && (a_wr_i[p].slot == a_wr_i[q].slot)) begin
          assume (a_wr_i[p].index != a_wr_i[q].index);
        end
        if (b_wr_i[p].valid && b_wr_i[q].valid && (b_wr_i[p].slot == b_wr_i[q].slot)) begin
          assume (b_wr_i[p].index != b_wr_i[q].index);
        end
      end
    end
    if (a_step_done_i) begin
      assume (a_free);
    end
    if (b_step_done_i) begin
      assume (b_free);
    end
    if (rd_en_i) begin
      assume (rd_ready);
      assume ((rd_a_row_i & 4'(ROWS - 1)) == '0);
    end
    if (release_i) begin
      assume (rd_ready);
    end
  end

  // reference model of the pointers and valid bits, which says the regions math owns
  logic [SRC_BANKS-1:0] a_valid_q;
  logic [SRC_BANKS-1:0] b_valid_q;
  logic                 a_wr_bank_q;
  logic                 b_wr_bank_q;
  logic                 rd_bank_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      a_valid_q   <= '0;
      b_valid_q   <= '0;
      a_wr_bank_q <= 1'b0;
      b_wr_bank_q <= 1'b0;
      rd_bank_q   <= 1'b0;
    end else begin
      if (release_i) begin
        a_valid_q[rd_bank_q] <= 1'b0;
        b_valid_q[rd_bank_q] <= 1'b0;
        rd_bank_q            <= !rd_bank_q;
      end
      if (a_step_done_i) begin
        a_valid_q[a_wr_bank_q] <= 1'b1;
        a_wr_bank_q            <= !a_wr_bank_q;
      end
      if (b_step_done_i) begin
        b_valid_q[b_wr_bank_q] <= 1'b1;
        b_wr_bank_q            <= !b_wr_bank_q;
      end
    end
  end

  // write enables reaching each bank's storage
  logic [SRC_BANKS-1:0] a_written;
  logic [SRC_BANKS-1:0] b_written;

  assign a_written[0] = |u_dut.g_bank[0].a_we_bank;
  assign a_written[1] = |u_dut.g_bank[1].a_we_bank;
  assign b_written[0] = |u_dut.g_bank[0].b_we_bank;
  assign b_written[1] = |u_dut.g_bank[1].b_we_bank;

  logic a_wr_any;
  logic b_wr_any;

  always_comb begin
    a_wr_any = 1'b0;
    b_wr_any = 1'b0;
    for (int unsigned p = 0; p < UNPACK_WR_ROWS; p++) begin
      a_wr_any |= a_wr_i[p].valid;
      b_wr_any |= b_wr_i[p].valid;
    end
  end

  always_comb begin
    if (rst_ni) begin
      // handshake outputs follow the reference model
      assert (a_free == !a_valid_q[a_wr_bank_q]);
      assert (b_free == !b_valid_q[b_wr_bank_q]);
      assert (rd_ready == (a_valid_q[rd_bank_q] && b_valid_q[rd_bank_q]));

      // no element of a region is written while math owns it
      for (int unsigned g = 0; g < SRC_BANKS; g++) begin
        if (a_valid_q[g]) begin
          assert (!a_written[g]);
        end
        if (b_valid_q[g]) begin
          assert (!b_written[g]);
        end
      end

      // unpacker writes reach their own write bank only
      assert (a_written == (a_wr_any ? (2'b01 << a_wr_bank_q) : 2'b00));
      assert (b_written == (b_wr_any ? (2'b01 << b_wr_bank_q) : 2'b00));

      // design state matches the reference, which makes the proof inductive
      assert (u_dut.a_valid_q == a_valid_q);
      assert (u_dut.b_valid_q == b_valid_q);
      assert (u_dut.a_wr_bank_q == a_wr_bank_q);
      assert (u_dut.b_wr_bank_q == b_wr_bank_q);
      assert (u_dut.rd_bank_q == rd_bank_q);

      // an unpacker fills one bank while math owns the other
      cover (a_wr_any && a_valid_q[!a_wr_bank_q] && rd_ready && rd_en_i);
      cover (b_wr_any && b_valid_q[!b_wr_bank_q] && release_i);
    end
  end

endmodule
