// One lookup lane: ingress, root table, level stages and result.
module hem_lane
  import hem_pkg::*;
#(
    parameter hem_cfg_t CFG = HEM_CFG_FULL,
    parameter type req_t = hem_req_t,
    parameter type rsp_t = hem_rsp_t,
    localparam int unsigned SLOT_W = $clog2(CFG.frame_len)
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic [SLOT_W-1:0]                   slot_i,
    input  logic                                init_done_i,
    input  logic                                req_valid_i,
    output logic                                req_ready_o,
    input  req_t                                req_i,
    output logic                                rsp_valid_o,
    output rsp_t                                rsp_o,
    input  hem_probe_t                          probe_i,
    output hem_probe_rsp_t                      probe_rsp_o,
    input  hem_mnt_root_t                       mnt_root_i,
    output hem_tap_root_t                       tap_root_o,
    input  hem_mnt_default_t                    mnt_default_i,
    output hem_tap_default_t                    tap_default_o,
    input  hem_mnt_node_t [1:0][MAX_STAGES-1:0] mnt_node_i,
    output hem_tap_node_t [1:0][MAX_STAGES-1:0] tap_node_o,
    output hem_ovf_query_t                      ovf_query_o,
    input  hem_ovf_result_t                     ovf_result_i
);
endmodule
