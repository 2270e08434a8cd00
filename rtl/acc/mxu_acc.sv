`include "mxu_assert.svh"

module mxu_acc
  import mxu_pkg::*;
#(
  parameter  int unsigned ROWS  = 8,
  localparam int unsigned SLOTS = ROWS * COLS
) (
  input logic clk_i,
  input logic rst_ni,

  // math port
  input  acc_rd_t             math_rd_i,
  output slot_t   [SLOTS-1:0] math_rd_data_o,
  // the write's format and last flag serve the sequencer only
  // verilator lint_off UNUSEDSIGNAL
  input  acc_wr_t             math_wr_i,
  // verilator lint_on UNUSEDSIGNAL
  input  slot_t   [SLOTS-1:0] math_wr_data_i,

  // pack port
  input  acc_rd_t             pack_rd_i,
  output logic                pack_rd_gnt_o,
  output logic                pack_rvalid_o,
  output slot_t   [SLOTS-1:0] pack_rd_data_o
);

  localparam int unsigned ROW_BITS = COLS * SLOT_W;

  typedef logic [ROW_BITS-1:0] row_t;
  typedef slot_t [COLS-1:0] row_slots_t;
  typedef slot_t [SLOTS-1:0] block_t;
  typedef logic [ACC_BLOCK_W-1:0] addr_t;

  // pack arbitration, math always wins
  logic pack_math_rd_clash;
  logic pack_math_wr_clash;

  assign pack_math_rd_clash = math_rd_i.valid && (math_rd_i.half == pack_rd_i.half);
  assign pack_math_wr_clash = math_wr_i.valid && (math_wr_i.half == pack_rd_i.half)
                           && (math_wr_i.block == pack_rd_i.block);
  assign pack_rd_gnt_o = pack_rd_i.valid && !pack_math_rd_clash && !pack_math_wr_clash;

  // requests of each half
  logic  [ACC_HALVES-1:0] rd_en;
  addr_t [ACC_HALVES-1:0] rd_addr;
  logic  [ACC_HALVES-1:0] wr_en;
  logic  [ACC_HALVES-1:0] math_uses;
  logic  [ACC_HALVES-1:0] pack_uses;

  for (genvar h = 0; h < ACC_HALVES; h++) begin : g_request
    localparam logic HALF = (h == 1);

    assign math_uses[h] = math_rd_i.valid && (math_rd_i.half == HALF);
    assign pack_uses[h] = pack_rd_gnt_o && (pack_rd_i.half == HALF);
    assign rd_en[h]     = math_uses[h] || pack_uses[h];
    assign rd_addr[h]   = math_uses[h] ? math_rd_i.block : pack_rd_i.block;
    assign wr_en[h]     = math_wr_i.valid && (math_wr_i.half == HALF);
  end

  // one request copy per RAM
  logic  [ACC_HALVES-1:0][ROWS-1:0] rd_en_q;
  addr_t [ACC_HALVES-1:0][ROWS-1:0] rd_addr_q;
  logic  [ACC_HALVES-1:0][ROWS-1:0] wr_en_q;
  addr_t [ACC_HALVES-1:0][ROWS-1:0] wr_addr_q;
  row_t  [ACC_HALVES-1:0][ROWS-1:0] rd_data;

  for (genvar h = 0; h < ACC_HALVES; h++) begin : g_half
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      // keep the copies from merging
      (* keep *)
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          rd_en_q[h][r] <= 1'b0;
          wr_en_q[h][r] <= 1'b0;
        end else begin
          rd_en_q[h][r] <= rd_en[h];
          wr_en_q[h][r] <= wr_en[h];
        end
      end

      (* keep *)
      always_ff @(posedge clk_i) begin
        rd_addr_q[h][r] <= rd_addr[h];
        wr_addr_q[h][r] <= math_wr_i.block;
      end

      mxu_ram_1r1w #(
        .DEPTH(ACC_BLOCKS),
        .WIDTH(ROW_BITS)
      ) u_ram (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .rd_en_i  (rd_en_q[h][r]),
        .rd_addr_i(rd_addr_q[h][r]),
        .rd_data_o(rd_data[h][r]),
        .wr_en_i  (wr_en_q[h][r]),
        .wr_addr_i(wr_addr_q[h][r]),
        .wr_data_i(row_t'(math_wr_data_i[r*COLS+:COLS]))
      );

      `MXU_ASSERT(acc_no_same_row_rd_wr,
                  !(rd_en_q[h][r] && wr_en_q[h][r] && (rd_addr_q[h][r] == wr_addr_q[h][r])))
    end
  end

  // RAM access and half select
  logic                  math_access_q;
  logic                  math_access_half_q;
  logic                  pack_access_q;
  logic                  pack_access_half_q;
  logic                  pack_rvalid_q;
  logic       [ROWS-1:0] math_take_q;
  logic       [ROWS-1:0] math_take_half_q;
  logic       [ROWS-1:0] pack_take_q;
  logic       [ROWS-1:0] pack_take_half_q;
  row_slots_t [ROWS-1:0] math_rd_data_q;
  row_slots_t [ROWS-1:0] pack_rd_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      math_access_q      <= 1'b0;
      math_access_half_q <= 1'b0;
      pack_access_q      <= 1'b0;
      pack_access_half_q <= 1'b0;
      pack_rvalid_q      <= 1'b0;
    end else begin
      math_access_q <= math_rd_i.valid;
      pack_access_q <= pack_rd_gnt_o;
      pack_rvalid_q <= pack_take_q[0];
      if (math_rd_i.valid) begin
        math_access_half_q <= math_rd_i.half;
      end
      if (pack_rd_gnt_o) begin
        pack_access_half_q <= pack_rd_i.half;
      end
    end
  end

  for (genvar r = 0; r < ROWS; r++) begin : g_take
    (* keep *)
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        math_take_q[r]      <= 1'b0;
        math_take_half_q[r] <= 1'b0;
        pack_take_q[r]      <= 1'b0;
        pack_take_half_q[r] <= 1'b0;
      end else begin
        math_take_q[r]      <= math_access_q;
        math_take_half_q[r] <= math_access_half_q;
        pack_take_q[r]      <= pack_access_q;
        pack_take_half_q[r] <= pack_access_half_q;
      end
    end

    always_ff @(posedge clk_i) begin
      if (math_take_q[r]) begin
        math_rd_data_q[r] <= row_slots_t'(rd_data[math_take_half_q[r]][r]);
      end
      if (pack_take_q[r]) begin
        pack_rd_data_q[r] <= row_slots_t'(rd_data[pack_take_half_q[r]][r]);
      end
    end
  end

  assign math_rd_data_o = block_t'(math_rd_data_q);
  assign pack_rvalid_o  = pack_rvalid_q;
  assign pack_rd_data_o = block_t'(pack_rd_data_q);

`ifndef SYNTHESIS
  // port sharing
  `MXU_ASSERT_KNOWN(acc_ctrl_known, {math_rd_i.valid, math_wr_i.valid, pack_rd_i.valid})
  `MXU_ASSERT(acc_math_rd_known, math_rd_i.valid |-> !$isunknown({math_rd_i.half, math_rd_i.block}))
  `MXU_ASSERT(acc_math_wr_known, math_wr_i.valid |-> !$isunknown({math_wr_i.half, math_wr_i.block}))
  `MXU_ASSERT(acc_pack_rd_known, pack_rd_i.valid |-> !$isunknown({pack_rd_i.half, pack_rd_i.block}))

  // held pack request, probed by the top-level testbench
  logic                 pack_hold;
  logic [ACC_BLOCK_W:0] pack_where;

  assign pack_hold  = pack_rd_i.valid && !pack_rd_gnt_o;
  assign pack_where = {pack_rd_i.half, pack_rd_i.block};

  `MXU_ASSERT(acc_pack_rd_held, pack_hold |=> pack_rd_i.valid && $stable(pack_where))

  // read results against a model of the halves kept from the ports alone
  // a read must return its block as left by every math write requested no later than the
  // read, which a math write and a pack grant of one block in one cycle would break, and
  // blocks not written since reset are not compared
  localparam int unsigned READ_LATENCY = 1 + ACC_RD_LATENCY;
  localparam int unsigned READERS = 2;
  localparam int unsigned MATH = 0;
  localparam int unsigned PACK = 1;

  if (READ_LATENCY != 3) begin : g_latency_check
    $error("the read checks are staged for a read latency of three cycles");
  end

  typedef logic [ACC_BLOCK_W:0] where_t;

  // model contents, written with the data a cycle after the request
  block_t                             model_q             [ACC_HALVES*ACC_BLOCKS];
  logic   [ACC_HALVES*ACC_BLOCKS-1:0] model_known_q;
  logic                               model_write_q;
  where_t                             model_write_where_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_known_q <= '0;
      model_write_q <= 1'b0;
    end else begin
      model_write_q <= math_wr_i.valid;
      if (model_write_q) begin
        model_known_q[model_write_where_q] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (math_wr_i.valid) begin
      model_write_where_q <= {math_wr_i.half, math_wr_i.block};
    end
    if (model_write_q) begin
      model_q[model_write_where_q] <= math_wr_data_i;
    end
  end

  // reads of math and granted reads of pack, stage s holding those requested s cycles ago
  // at stage 2 the model holds every write requested up to the read's cycle and no later one
  logic   [   READERS-1:0]              read_valid;
  where_t [   READERS-1:0]              read_where;
  logic   [READ_LATENCY:1][READERS-1:0] check_valid_q;
  where_t [           2:1][READERS-1:0] check_where_q;
  logic   [   READERS-1:0]              check_known_q;
  block_t [   READERS-1:0]              check_data_q;

  assign read_valid[MATH] = math_rd_i.valid;
  assign read_where[MATH] = {math_rd_i.half, math_rd_i.block};
  assign read_valid[PACK] = pack_rd_gnt_o;
  assign read_where[PACK] = pack_where;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_valid_q <= '0;
      check_known_q <= '0;
    end else begin
      check_valid_q[1] <= read_valid;
      for (int unsigned s = 2; s <= READ_LATENCY; s++) begin
        check_valid_q[s] <= check_valid_q[s-1];
      end
      for (int unsigned i = 0; i < READERS; i++) begin
        check_known_q[i] <= model_known_q[check_where_q[2][i]];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < READERS; i++) begin
      if (read_valid[i]) begin
        check_where_q[1][i] <= read_where[i];
      end
      if (check_valid_q[1][i]) begin
        check_where_q[2][i] <= check_where_q[1][i];
      end
      if (check_valid_q[2][i]) begin
        check_data_q[i] <= model_q[check_where_q[2][i]];
      end
    end
  end

  logic [READERS-1:0] compared;

  for (genvar i = 0; i < READERS; i++) begin : g_compared
    assign compared[i] = check_valid_q[READ_LATENCY][i] && check_known_q[i];
  end

  `MXU_ASSERT(acc_math_rd_data, compared[MATH] |-> (math_rd_data_o == check_data_q[MATH]))
  `MXU_ASSERT(acc_pack_rd_data, compared[PACK] |-> (pack_rd_data_o == check_data_q[PACK]))
  `MXU_ASSERT(acc_pack_rd_latency, pack_rvalid_o == check_valid_q[READ_LATENCY][PACK])
`endif

endmodule
