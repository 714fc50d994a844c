// Node memory stand-in for proofs of read timing: every read returns a free word and outcome.
module hem_level_mem
  import hem_pkg::*;
#(
    parameter hem_cfg_t CFG = HEM_CFG_FULL,
    parameter logic FAMILY = FAM_V4,
    parameter int unsigned STAGE = 0
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 en_i,
    input  logic                                 write_i,
    input  logic      [               PTR_W-1:0] addr_i,
    input  hem_node_t                            node_i,
    output hem_node_t                            node_o,
    output hem_ecc_e                             ecc_o,
    output logic      [SECDED_GRANULE_IDX_W-1:0] granule_o,
    output logic      [       SECDED_SYND_W-1:0] syndrome_o
);

  // The outputs are left undriven, which the proof flow takes as a free
  // value in every cycle. The timing rules proved with this stand-in hold
  // whatever the memory returns.
  logic unused_ok;
  assign unused_ok = ^{clk, rst_n, en_i, write_i, addr_i, node_i, FAMILY, STAGE};

endmodule
