// Tree update engine: probes, admission, node edits and completions.
module hem_tree_engine
  import hem_pkg::*;
#(
    parameter hem_cfg_t CFG = HEM_CFG_FULL,
    localparam int unsigned SLOT_W = $clog2(CFG.frame_len)
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic [SLOT_W-1:0]                        slot_i,
    input  logic                                     grant_valid_i,
    output logic                                     grant_ready_o,
    input  hem_grant_t                               grant_i,
    output logic                                     step_valid_o,
    output hem_step_t                                step_o,
    output logic                                     cpl_valid_o,
    input  logic                                     cpl_ready_i,
    output hem_cpl_req_t                             cpl_o,
    output hem_map_req_t                             part_query_o,
    input  hem_map_rsp_t                             part_answer_i,
    output hem_route_delta_t                         route_delta_o,
    output hem_vrf_use_t                             engine_vrf_o,
    output logic                                     adm_valid_o,
    output hem_adm_req_t                             adm_o,
    input  logic                                     adm_done_i,
    input  hem_adm_rsp_t                             adm_rsp_i,
    output logic                                     adm_release_o,
    output logic                                     pop_valid_o,
    output logic [CLASS_W-1:0]                       pop_class_o,
    input  logic                                     pop_done_i,
    input  logic [PTR_W-1:0]                         pop_ptr_i,
    output logic                                     free_valid_o,
    output hem_free_t                                free_o,
    output logic                                     wave_valid_o,
    input  logic                                     wave_ready_i,
    output hem_wave_t                                wave_o,
    input  logic                                     wave_done_i,
    input  hem_tap_root_t [1:0]                      tap_root_i,
    input  hem_tap_default_t [1:0]                   tap_default_i,
    input  hem_tap_node_t [1:0][1:0][MAX_STAGES-1:0] tap_node_i,
    input  hem_probe_rsp_t [1:0]                     probe_rsp_i,
    input  hem_ovf_probe_rsp_t                       ovf_probe_rsp_i
);
endmodule
