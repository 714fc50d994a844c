// Register file on the AXI4-Lite subordinate port.
module hem_host_regs
  import hem_pkg::*;
#(
    parameter hem_cfg_t CFG = HEM_CFG_FULL,
    parameter int unsigned ADDR_W = 16,
    localparam int unsigned P = CFG.partitions
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       s_axil_awvalid,
    output logic                       s_axil_awready,
    input  logic [ADDR_W-1:0]          s_axil_awaddr,
    input  logic [2:0]                 s_axil_awprot,
    input  logic                       s_axil_wvalid,
    output logic                       s_axil_wready,
    input  logic [31:0]                s_axil_wdata,
    input  logic [3:0]                 s_axil_wstrb,
    output logic                       s_axil_bvalid,
    input  logic                       s_axil_bready,
    output logic [1:0]                 s_axil_bresp,
    input  logic                       s_axil_arvalid,
    output logic                       s_axil_arready,
    input  logic [ADDR_W-1:0]          s_axil_araddr,
    input  logic [2:0]                 s_axil_arprot,
    output logic                       s_axil_rvalid,
    input  logic                       s_axil_rready,
    output logic [31:0]                s_axil_rdata,
    output logic [1:0]                 s_axil_rresp,
    input  logic                       init_done_i,
    output hem_ring_cfg_t [P-1:0]      ring_cfg_o,
    output logic [P-1:0]               ring_restart_o,
    input  hem_ring_status_t [P-1:0]   ring_status_i,
    output logic [P-1:0][WEIGHT_W-1:0] weight_o,
    output logic [WEIGHT_W-1:0]        max_weight_o,
    output hem_map_req_t               map_wr_o,
    input  hem_map_rsp_t               map_wr_i,
    output hem_map_req_t               map_rd_o,
    input  hem_map_rsp_t               map_rd_i,
    output logic                       irq_o
);
endmodule
