// Top-level testbench of the Hematite-LPM engine in its reduced configuration.
// Testbench code: bookkeeping in clocked blocks is blocking on purpose,
// variables start from their declared values, counters are int and widen
// narrower port fields, and records keep fields that only messages use.
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off UNUSEDSIGNAL */
// Driver outputs are set by tasks from whichever thread calls them, and reset
// is sampled by clocked checks as well as used asynchronously.
/* verilator lint_off MULTIDRIVEN */
/* verilator lint_off SYNCASYNCNET */
module tb_hem_top;
  import hem_pkg::*;
  import hem_ref_pkg::*;
  import hem_tb_pkg::*;

  `define HEM_TB_DUT \
    hem_top #(.CFG(CFG), .req_t(hem_req_t), .rsp_t(hem_rsp_t), .AXIL_ADDR_W(16), .AXI_ID_W(AXI_ID_W))
  `include "hem_tb_top_setup.svh"

  `include "hem_top_tests.svh"
  `include "hem_top_ecc_tests.svh"
  `include "hem_top_ecc_maint_tests.svh"
  `include "hem_top_refusal_tests.svh"
  `include "hem_top_cov_tests.svh"
  `include "hem_top_review_tests.svh"
  `include "hem_top_update_tests.svh"
  `include "hem_top_host_tests.svh"
  `include "hem_top_check_tests.svh"
  `include "hem_top_field_tests.svh"
  `include "hem_top_race_tests.svh"

  // MAIN
  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "all";
    void'($value$plusargs("MAX_CYCLES=%d", max_cycles));
    void'($value$plusargs("MAX_ERRORS=%d", max_errors));
    trace_host = $test$plusargs("TRACE_HOST");
    $display("test %s, reduced configuration, %0d VRFs, %0d partitions", test_name, VRFS, PARTS);
    if (test_name == "all") begin
      foreach (all_tests[i]) run_one(all_tests[i]);
      foreach (tree_tests[i]) run_one(tree_tests[i]);
    end else begin
      run_one(test_name);
    end
    if (errors != 0) finish_fail($sformatf("%0d errors", errors));
    $display("TEST PASSED");
    verdict_line();
    $finish;
  end

endmodule
