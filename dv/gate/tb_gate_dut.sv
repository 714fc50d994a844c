// Netlist of hem_top between a late clock and late inputs, free of races with the testbench.
`include "tb_gate_cfg.svh"

module tb_gate_dut
  import hem_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    input logic [1:0]      req_valid_i,
    output logic [1:0]     req_ready_o,
    input hem_req_t [1:0]  req_i,
    output logic [1:0]     rsp_valid_o,
    output hem_rsp_t [1:0] rsp_o,
    input logic            s_axil_awvalid,
    output logic           s_axil_awready,
    input logic [15:0]     s_axil_awaddr,
    input logic [2:0]      s_axil_awprot,
    input logic            s_axil_wvalid,
    output logic           s_axil_wready,
    input logic [31:0]     s_axil_wdata,
    input logic [3:0]      s_axil_wstrb,
    output logic           s_axil_bvalid,
    input logic            s_axil_bready,
    output logic [1:0]     s_axil_bresp,
    input logic            s_axil_arvalid,
    output logic           s_axil_arready,
    input logic [15:0]     s_axil_araddr,
    input logic [2:0]      s_axil_arprot,
    output logic           s_axil_rvalid,
    input logic            s_axil_rready,
    output logic [31:0]    s_axil_rdata,
    output logic [1:0]     s_axil_rresp,
    output logic           m_axi_awvalid,
    input logic            m_axi_awready,
    output logic [3:0]     m_axi_awid,
    output logic [63:0]    m_axi_awaddr,
    output logic [7:0]     m_axi_awlen,
    output logic [2:0]     m_axi_awsize,
    output logic [1:0]     m_axi_awburst,
    output logic [3:0]     m_axi_awcache,
    output logic [2:0]     m_axi_awprot,
    output logic           m_axi_wvalid,
    input logic            m_axi_wready,
    output logic [127:0]   m_axi_wdata,
    output logic [15:0]    m_axi_wstrb,
    output logic           m_axi_wlast,
    input logic            m_axi_bvalid,
    output logic           m_axi_bready,
    input logic [3:0]      m_axi_bid,
    input logic [1:0]      m_axi_bresp,
    output logic           m_axi_arvalid,
    input logic            m_axi_arready,
    output logic [3:0]     m_axi_arid,
    output logic [63:0]    m_axi_araddr,
    output logic [7:0]     m_axi_arlen,
    output logic [2:0]     m_axi_arsize,
    output logic [1:0]     m_axi_arburst,
    output logic [3:0]     m_axi_arcache,
    output logic [2:0]     m_axi_arprot,
    input logic            m_axi_rvalid,
    output logic           m_axi_rready,
    input logic [3:0]      m_axi_rid,
    input logic [127:0]    m_axi_rdata,
    input logic [1:0]      m_axi_rresp,
    input logic            m_axi_rlast,
    output logic           irq_o
);

  // SKEW
  // The netlist has no delays, so its flops would switch in the same time step as
  // the testbench samples them. Its clock comes one time step late and its inputs
  // two steps late instead, which keeps the cycle relation of the RTL run.
  logic clk_late;
  assign #1 clk_late = clk;

  logic rst_n_late;
  logic [1:0] req_valid_i_late;
  hem_req_t [1:0] req_i_late;
  logic s_axil_awvalid_late;
  logic [15:0] s_axil_awaddr_late;
  logic [2:0] s_axil_awprot_late;
  logic s_axil_wvalid_late;
  logic [31:0] s_axil_wdata_late;
  logic [3:0] s_axil_wstrb_late;
  logic s_axil_bready_late;
  logic s_axil_arvalid_late;
  logic [15:0] s_axil_araddr_late;
  logic [2:0] s_axil_arprot_late;
  logic s_axil_rready_late;
  logic m_axi_awready_late;
  logic m_axi_wready_late;
  logic m_axi_bvalid_late;
  logic [3:0] m_axi_bid_late;
  logic [1:0] m_axi_bresp_late;
  logic m_axi_arready_late;
  logic m_axi_rvalid_late;
  logic [3:0] m_axi_rid_late;
  logic [127:0] m_axi_rdata_late;
  logic [1:0] m_axi_rresp_late;
  logic m_axi_rlast_late;

  assign #2 rst_n_late = rst_n;
  assign #2 req_valid_i_late = req_valid_i;
`ifdef TB_GATE_PROOF
  // The proof-size block keys IPv4 on key[7:0] and the reference model on
  // the top of the address, so the top octet is copied into the low one.
  // Routes of up to 8 bits then give both the same answer.
  hem_req_t [1:0] req_keyed;

  always_comb begin
    req_keyed = req_i;
    for (int lane = 0; lane < 2; lane++) begin
      if (req_i[lane].family == FAM_V4) req_keyed[lane].key[7:0] = req_i[lane].key[31:24];
    end
  end

  assign #2 req_i_late = req_keyed;
`else
  assign #2 req_i_late = req_i;
`endif
  assign #2 s_axil_awvalid_late = s_axil_awvalid;
  assign #2 s_axil_awaddr_late = s_axil_awaddr;
  assign #2 s_axil_awprot_late = s_axil_awprot;
  assign #2 s_axil_wvalid_late = s_axil_wvalid;
  assign #2 s_axil_wdata_late = s_axil_wdata;
  assign #2 s_axil_wstrb_late = s_axil_wstrb;
  assign #2 s_axil_bready_late = s_axil_bready;
  assign #2 s_axil_arvalid_late = s_axil_arvalid;
  assign #2 s_axil_araddr_late = s_axil_araddr;
  assign #2 s_axil_arprot_late = s_axil_arprot;
  assign #2 s_axil_rready_late = s_axil_rready;
  assign #2 m_axi_awready_late = m_axi_awready;
  assign #2 m_axi_wready_late = m_axi_wready;
  assign #2 m_axi_bvalid_late = m_axi_bvalid;
  assign #2 m_axi_bid_late = m_axi_bid;
  assign #2 m_axi_bresp_late = m_axi_bresp;
  assign #2 m_axi_arready_late = m_axi_arready;
  assign #2 m_axi_rvalid_late = m_axi_rvalid;
  assign #2 m_axi_rid_late = m_axi_rid;
  assign #2 m_axi_rdata_late = m_axi_rdata;
  assign #2 m_axi_rresp_late = m_axi_rresp;
  assign #2 m_axi_rlast_late = m_axi_rlast;

  // NETLIST
  // TB_GATE_RTL puts the RTL at the configuration of the test in its place,
  // to check the testbench itself.
`ifdef TB_GATE_RTL
  hem_top #(
      .CFG(`TB_GATE_CFG)
  ) u_top (
`else
  hem_top u_top (
`endif
      .clk           (clk_late),
      .rst_n         (rst_n_late),
      .req_valid_i   (req_valid_i_late),
      .req_ready_o   (req_ready_o),
      .req_i         (req_i_late),
      .rsp_valid_o   (rsp_valid_o),
      .rsp_o         (rsp_o),
      .s_axil_awvalid(s_axil_awvalid_late),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr_late),
      .s_axil_awprot (s_axil_awprot_late),
      .s_axil_wvalid (s_axil_wvalid_late),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata_late),
      .s_axil_wstrb  (s_axil_wstrb_late),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready_late),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid_late),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr_late),
      .s_axil_arprot (s_axil_arprot_late),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready_late),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (m_axi_awready_late),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_awcache (m_axi_awcache),
      .m_axi_awprot  (m_axi_awprot),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (m_axi_wready_late),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_bvalid  (m_axi_bvalid_late),
      .m_axi_bready  (m_axi_bready),
      .m_axi_bid     (m_axi_bid_late),
      .m_axi_bresp   (m_axi_bresp_late),
      .m_axi_arvalid (m_axi_arvalid),
      .m_axi_arready (m_axi_arready_late),
      .m_axi_arid    (m_axi_arid),
      .m_axi_araddr  (m_axi_araddr),
      .m_axi_arlen   (m_axi_arlen),
      .m_axi_arsize  (m_axi_arsize),
      .m_axi_arburst (m_axi_arburst),
      .m_axi_arcache (m_axi_arcache),
      .m_axi_arprot  (m_axi_arprot),
      .m_axi_rvalid  (m_axi_rvalid_late),
      .m_axi_rready  (m_axi_rready),
      .m_axi_rid     (m_axi_rid_late),
      .m_axi_rdata   (m_axi_rdata_late),
      .m_axi_rresp   (m_axi_rresp_late),
      .m_axi_rlast   (m_axi_rlast_late),
      .irq_o         (irq_o)
  );

endmodule
