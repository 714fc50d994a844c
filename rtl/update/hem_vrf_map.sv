// VRF to partition map with per-VRF route counts.
module hem_vrf_map
  import hem_pkg::*;
#(
    parameter hem_cfg_t CFG = HEM_CFG_FULL,
    localparam int unsigned P = CFG.partitions
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  hem_map_req_t                             map_wr_i,
    output hem_map_rsp_t                             map_wr_o,
    input  hem_map_req_t                             map_rd_i,
    output hem_map_rsp_t                             map_rd_o,
    input  hem_map_req_t                             part_query_i,
    output hem_map_rsp_t                             part_answer_o,
    input  hem_route_delta_t                         route_delta_i,
    input  hem_vrf_use_t [P-1:0][CFG.queue_depth-1:0] queue_vrf_i,
    input  hem_vrf_use_t [P-1:0]                     suspended_vrf_i,
    input  hem_vrf_use_t                             engine_vrf_i
);
endmodule
