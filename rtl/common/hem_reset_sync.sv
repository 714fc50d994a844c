// Reset synchronizer: asserts asynchronously, releases on the clock.
module hem_reset_sync (
    input  logic clk,
    input  logic rst_ni,
    output logic rst_no
);

  localparam int unsigned STAGES = 2;

  // The released reset is also sampled by the assertions' disable iff, which
  // lint reads as a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  logic [STAGES-1:0] sync_q;
  /* verilator lint_on SYNCASYNCNET */

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[STAGES-2:0], 1'b1};
    end
  end

  assign rst_no = sync_q[STAGES-1];

  // ASSERTIONS
  // The reset in disable iff looks like a synchronous use of rst_n to lint.
  // verilator lint_off SYNCASYNCNET
`ifndef SYNTHESIS
  assert property (@(posedge clk) !rst_ni |-> ##1 !rst_no)
  else $error("hem_reset_sync: reset output released while the input is asserted");
`endif

endmodule
