// Deficit round robin over partitions for the reserved write slot.
module hem_sched
  import hem_pkg::*;
#(
    parameter hem_cfg_t CFG = HEM_CFG_FULL,
    localparam int unsigned P = CFG.partitions
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic [P-1:0]                 queue_valid_i,
    input  hem_cmd_t [P-1:0]             queue_head_i,
    output logic [P-1:0]                 queue_pop_o,
    input  logic [P-1:0][WEIGHT_W-1:0]   weight_i,
    input  logic [WEIGHT_W-1:0]          max_weight_i,
    input  logic [P-1:0][RING_IDX_W-1:0] cpl_free_i,
    input  logic                         cpl_valid_i,
    input  logic [PART_W-1:0]            cpl_partition_i,
    output logic                         grant_valid_o,
    input  logic                         grant_ready_i,
    output hem_grant_t                   grant_o,
    input  logic                         step_valid_i,
    input  hem_step_t                    step_i,
    output hem_vrf_use_t [P-1:0]         suspended_vrf_o
);
endmodule
