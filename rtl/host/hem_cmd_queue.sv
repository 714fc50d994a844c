// Per-partition command queues between the ring fetcher and the scheduler.
module hem_cmd_queue
  import hem_pkg::*;
#(
    parameter hem_cfg_t CFG = HEM_CFG_FULL,
    localparam int unsigned P = CFG.partitions
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic [P-1:0]                             push_i,
    input  hem_cmd_t                                 push_cmd_i,
    output logic [P-1:0]                             room_o,
    output logic [P-1:0]                             valid_o,
    output hem_cmd_t [P-1:0]                         head_o,
    input  logic [P-1:0]                             pop_i,
    output hem_vrf_use_t [P-1:0][CFG.queue_depth-1:0] vrf_use_o
);
endmodule
