// Short top-level test of the block's netlist, started from X, with lookups on both lanes.
// Testbench code: bookkeeping in clocked blocks is blocking on purpose,
// variables start from their declared values, and counters are int.
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off MULTIDRIVEN */
/* verilator lint_off SYNCASYNCNET */
`include "tb_gate_cfg.svh"

module tb_gate;
  import hem_pkg::*;
  import hem_ref_pkg::*;
  import hem_tb_pkg::*;

  `define HEM_TB_DUT tb_gate_dut
  `define HEM_TB_CFG `TB_GATE_CFG
  `include "hem_tb_top_setup.svh"

  `include "tb_gate_known.svh"
  `include "tb_gate_test.svh"
`ifdef TB_GATE_PROOF
  `include "tb_gate_proof_test.svh"
`endif

  // MAIN
  initial begin
    test_name  = "gate";
    max_cycles = 200_000;
`ifdef TB_GATE_PROOF
    $display("test %s, proof configuration, %0d VRFs, %0d partitions", test_name, VRFS, PARTS);
    gate_proof_test();
`else
    $display("test %s, reduced configuration, %0d VRFs, %0d partitions", test_name, VRFS, PARTS);
    gate_test();
`endif
    if (errors != 0) finish_fail($sformatf("%0d errors", errors));
    $display("TEST PASSED");
    verdict_line();
    $finish;
  end

endmodule
