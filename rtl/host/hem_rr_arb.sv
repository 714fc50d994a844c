// Round-robin arbiter that moves past the last grant it was told to take.
module hem_rr_arb #(
    parameter int unsigned N = 4,
    localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [    N-1:0] req_i,
    input  logic             take_i,
    output logic             valid_o,
    output logic [IDX_W-1:0] index_o,
    output logic [    N-1:0] grant_o
);

  // PRIORITY MASK
  // Requests at or above the mask boundary win over the rest.
  logic [N-1:0] upper_q;
  logic [N-1:0] upper_req;
  logic [N-1:0] pick_from;

  assign upper_req = req_i & upper_q;
  assign pick_from = (upper_req != '0) ? upper_req : req_i;

  always_comb begin
    index_o = '0;
    for (int i = N - 1; i >= 0; i--) begin
      if (pick_from[i]) begin
        index_o = IDX_W'(i);
      end
    end
  end

  assign valid_o = (req_i != '0);
  assign grant_o = valid_o ? (N'(1) << index_o) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upper_q <= '1;
    end else if (take_i && valid_o) begin
      upper_q <= ~((N'(1) << index_o) | ((N'(1) << index_o) - 1'b1));
    end
  end

  // ASSERTIONS
  // The reset in disable iff looks like a synchronous use of rst_n to lint.
  // verilator lint_off SYNCASYNCNET
`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant_o))
  else $error("hem_rr_arb: more than one grant");

  assert property (@(posedge clk) disable iff (!rst_n) (grant_o & ~req_i) == '0)
  else $error("hem_rr_arb: grant without request");

  assert property (@(posedge clk) disable iff (!rst_n) take_i |-> valid_o)
  else $error("hem_rr_arb: take without a grant");
`endif
  // verilator lint_on SYNCASYNCNET

endmodule
