// Node memory of one family and level, one replica.
module hem_level_mem
  import hem_pkg::*;
#(
    parameter hem_cfg_t CFG = HEM_CFG_FULL,
    parameter logic FAMILY = FAM_V4,
    parameter int unsigned STAGE = 0
) (
    input  logic             clk,
    input  logic             en_i,
    input  logic             write_i,
    input  logic [PTR_W-1:0] addr_i,
    input  hem_node_t        node_i,
    output hem_node_t        node_o
);
endmodule
