// One level of the search: memory read, correction and 16-way select.
module hem_level_stage
  import hem_pkg::*;
#(
    parameter hem_cfg_t CFG = HEM_CFG_FULL,
    parameter int unsigned STAGE = 0
) (
    input  logic                clk,
    input  logic                rst_n,
    input  hem_pipe_t           pipe_i,
    output hem_pipe_t           pipe_o,
    input  hem_mnt_node_t [1:0] mnt_i,
    output hem_tap_node_t [1:0] tap_o
);
endmodule
