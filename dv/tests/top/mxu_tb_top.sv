// plain port names for the cocotb bus models (cocotbext-apb prefix s_apb, cocotbext-axi prefix m_axi)
module mxu_tb_top
  import mxu_pkg::*;
#(
  parameter int unsigned ROWS = 8,
  parameter int unsigned AXI_ID_W = 4
) (
  input logic clk,
  // the design's assertions sample the reset in disable iff, which verilator counts as a synchronous use
  // verilator lint_off SYNCASYNCNET
  input logic rst_n,
  // verilator lint_on SYNCASYNCNET

  input  logic        s_apb_psel,
  input  logic        s_apb_penable,
  input  logic        s_apb_pwrite,
  input  logic [ 2:0] s_apb_pprot,
  input  logic [11:0] s_apb_paddr,
  input  logic [31:0] s_apb_pwdata,
  input  logic [ 3:0] s_apb_pstrb,
  output logic        s_apb_pready,
  output logic [31:0] s_apb_prdata,
  output logic        s_apb_pslverr,

  output logic [  AXI_ID_W-1:0] m_axi_awid,
  output logic [AXI_ADDR_W-1:0] m_axi_awaddr,
  output logic [           7:0] m_axi_awlen,
  output logic [           2:0] m_axi_awsize,
  output logic [           1:0] m_axi_awburst,
  output logic                  m_axi_awlock,
  output logic [           3:0] m_axi_awcache,
  output logic [           2:0] m_axi_awprot,
  output logic [           3:0] m_axi_awqos,
  output logic                  m_axi_awvalid,
  input  logic                  m_axi_awready,
  output logic [AXI_DATA_W-1:0] m_axi_wdata,
  output logic [AXI_STRB_W-1:0] m_axi_wstrb,
  output logic                  m_axi_wlast,
  output logic                  m_axi_wvalid,
  input  logic                  m_axi_wready,
  input  logic [  AXI_ID_W-1:0] m_axi_bid,
  input  logic [           1:0] m_axi_bresp,
  input  logic                  m_axi_bvalid,
  output logic                  m_axi_bready,
  output logic [  AXI_ID_W-1:0] m_axi_arid,
  output logic [AXI_ADDR_W-1:0] m_axi_araddr,
  output logic [           7:0] m_axi_arlen,
  output logic [           2:0] m_axi_arsize,
  output logic [           1:0] m_axi_arburst,
  output logic                  m_axi_arlock,
  output logic [           3:0] m_axi_arcache,
  output logic [           2:0] m_axi_arprot,
  output logic [           3:0] m_axi_arqos,
  output logic                  m_axi_arvalid,
  input  logic                  m_axi_arready,
  input  logic [  AXI_ID_W-1:0] m_axi_rid,
  input  logic [AXI_DATA_W-1:0] m_axi_rdata,
  input  logic [           1:0] m_axi_rresp,
  input  logic                  m_axi_rlast,
  input  logic                  m_axi_rvalid,
  output logic                  m_axi_rready,

  output logic irq,

  // design probes
  output logic       probe_dst_valid,
  output logic [2:0] probe_dst_dist,
  output logic       probe_pack_hold
);

  mxu_top #(
    .ROWS    (ROWS),
    .AXI_ID_W(AXI_ID_W)
  ) u_top (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .psel_i         (s_apb_psel),
    .penable_i      (s_apb_penable),
    .pwrite_i       (s_apb_pwrite),
    .pprot_i        (s_apb_pprot),
    .paddr_i        (s_apb_paddr),
    .pwdata_i       (s_apb_pwdata),
    .pstrb_i        (s_apb_pstrb),
    .pready_o       (s_apb_pready),
    .prdata_o       (s_apb_prdata),
    .pslverr_o      (s_apb_pslverr),
    .m_axi_awid_o   (m_axi_awid),
    .m_axi_awaddr_o (m_axi_awaddr),
    .m_axi_awlen_o  (m_axi_awlen),
    .m_axi_awsize_o (m_axi_awsize),
    .m_axi_awburst_o(m_axi_awburst),
    .m_axi_awlock_o (m_axi_awlock),
    .m_axi_awcache_o(m_axi_awcache),
    .m_axi_awprot_o (m_axi_awprot),
    .m_axi_awqos_o  (m_axi_awqos),
    .m_axi_awvalid_o(m_axi_awvalid),
    .m_axi_awready_i(m_axi_awready),
    .m_axi_wdata_o  (m_axi_wdata),
    .m_axi_wstrb_o  (m_axi_wstrb),
    .m_axi_wlast_o  (m_axi_wlast),
    .m_axi_wvalid_o (m_axi_wvalid),
    .m_axi_wready_i (m_axi_wready),
    .m_axi_bid_i    (m_axi_bid),
    .m_axi_bresp_i  (m_axi_bresp),
    .m_axi_bvalid_i (m_axi_bvalid),
    .m_axi_bready_o (m_axi_bready),
    .m_axi_arid_o   (m_axi_arid),
    .m_axi_araddr_o (m_axi_araddr),
    .m_axi_arlen_o  (m_axi_arlen),
    .m_axi_arsize_o (m_axi_arsize),
    .m_axi_arburst_o(m_axi_arburst),
    .m_axi_arlock_o (m_axi_arlock),
    .m_axi_arcache_o(m_axi_arcache),
    .m_axi_arprot_o (m_axi_arprot),
    .m_axi_arqos_o  (m_axi_arqos),
    .m_axi_arvalid_o(m_axi_arvalid),
    .m_axi_arready_i(m_axi_arready),
    .m_axi_rid_i    (m_axi_rid),
    .m_axi_rdata_i  (m_axi_rdata),
    .m_axi_rresp_i  (m_axi_rresp),
    .m_axi_rlast_i  (m_axi_rlast),
    .m_axi_rvalid_i (m_axi_rvalid),
    .m_axi_rready_o (m_axi_rready),
    .irq_o          (irq)
  );

  // the sizes of the unpack unit's layout build, which mxu_top does not pass down, with
  // the eight write ports of the engine's operand file
  // verilator lint_off DEFPARAM
`ifdef MXU_UNPACK_WR_ROWS
  defparam u_top.u_unpack.WR_ROWS = `MXU_UNPACK_WR_ROWS;
  defparam u_top.u_unpack.WR_PORTS = UNPACK_WR_ROWS;
`endif
`ifdef MXU_UNPACK_BUF_BEATS
  defparam u_top.u_unpack.BUF_BEATS = `MXU_UNPACK_BUF_BEATS;
`endif
  // verilator lint_on DEFPARAM

  // design probes
`ifdef MXU_GLS
  // a synthesized netlist keeps no internal net names
  assign probe_dst_valid = 1'b0;
  assign probe_dst_dist  = '0;
  assign probe_pack_hold = 1'b0;
`else
  assign probe_dst_valid = u_top.u_math_array.dst_read;
  assign probe_dst_dist  = u_top.u_math_array.dst_dist;
  assign probe_pack_hold = u_top.u_acc.pack_hold;
`endif

endmodule
