// IPv6 overflow table for routes longer than the tree key.
module hem_ovf_table
  import hem_pkg::*;
#(
    parameter hem_cfg_t CFG = HEM_CFG_FULL
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  hem_ovf_query_t [1:0]  query_i,
    output hem_ovf_result_t [1:0] result_o,
    input  hem_mnt_ovf_t          mnt_i,
    input  hem_ovf_probe_t        probe_i,
    output hem_ovf_probe_rsp_t    probe_rsp_o
);
endmodule
