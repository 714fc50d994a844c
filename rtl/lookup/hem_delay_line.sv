// Fixed delay of a vector by a number of register stages.
module hem_delay_line #(
    parameter int unsigned WIDTH = 1,
    parameter int unsigned DEPTH = 1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [WIDTH-1:0] data_i,
    output logic [WIDTH-1:0] data_o
);

  if (DEPTH == 0) begin : g_wire
    assign data_o = data_i;
  end else begin : g_regs
    logic [DEPTH-1:0][WIDTH-1:0] stage_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stage_q <= '0;
      end else begin
        stage_q[0] <= data_i;
        for (int unsigned i = 1; i < DEPTH; i++) begin
          stage_q[i] <= stage_q[i-1];
        end
      end
    end

    assign data_o = stage_q[DEPTH-1];
  end

  // ASSERTIONS
  // The reset in disable iff looks like a synchronous use of rst_n to lint.
  // verilator lint_off SYNCASYNCNET
`ifndef SYNTHESIS
  if (DEPTH > 0) begin : g_assert
    int unsigned filled;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        filled <= 0;
      end else if (filled < DEPTH) begin
        filled <= filled + 1;
      end
    end

    // The long $past is the point of this check, so its cost is accepted.
    /* verilator lint_off TICKCOUNT */
    assert property (@(posedge clk) disable iff (!rst_n) filled == DEPTH |-> data_o === $past(
        data_i, DEPTH
    ))
    else $error("hem_delay_line: output differs from the input %0d cycles ago", DEPTH);
    /* verilator lint_on TICKCOUNT */
  end
`endif

endmodule
