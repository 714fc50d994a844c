`ifndef TB_GATE_CFG_SVH
`define TB_GATE_CFG_SVH
// TB_GATE_PROOF selects the proof-size block and its test.
`ifdef TB_GATE_PROOF
`define TB_GATE_CFG HEM_CFG_PROOF
`else
`define TB_GATE_CFG HEM_CFG_REDUCED
`endif
`endif
