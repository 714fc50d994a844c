// Open flag of a port, low in reset and in the first cycle after it.
module hem_port_open (
    input  logic clk,
    input  logic rst_n,
    output logic open_o
);

  // Readies come from this flop so that no channel accepts while in reset.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_o <= 1'b0;
    end else begin
      open_o <= 1'b1;
    end
  end

  // ASSERTIONS
  // The reset in disable iff looks like a synchronous use of rst_n to lint.
  // verilator lint_off SYNCASYNCNET
`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) open_o |=> open_o)
  else $error("hem_port_open: port closed without a reset");
`endif
  // verilator lint_on SYNCASYNCNET

endmodule
