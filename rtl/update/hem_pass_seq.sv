// Pass sequencing of a command that runs as a boundary pass and a start pass.
module hem_pass_seq
  import hem_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    input  logic              clear_i,           // engine idle
    input  logic              two_leaf_i,        // decision of a two-leaf insert
    input  logic              split_i,           // decision of a delete split in two passes
    input  logic              pass_end_i,        // first pass handed its frees over
    input  logic              admitted_i,        // admission of this pass answered ok
    input  logic              release_i,         // admitted words released
    input  logic              remove_i,
    input  logic [ADDR_W-1:0] start_i,
    input  logic [ADDR_W-1:0] bound_i,
    input  logic              bound_valid_i,
    input  logic [CODE_W-1:0] len_i,
    output logic              bound_pass_o,      // boundary pass runs
    output logic              bound_done_o,      // insert's boundary pass done, start pass runs
    output logic              split_o,           // the passes of a split delete run
    output logic              more_o,            // another pass follows this one
    output logic              held_o,            // admitted words kept for the start pass
    output logic [ADDR_W-1:0] key_addr_o,        // the pass's entry {key_addr, key_len}
    output logic [CODE_W-1:0] key_len_o,
    output logic              key_bound_valid_o
);

  logic bound_pass_q;
  logic bound_done_q;
  logic split_q;
  logic held_q;

  // PASS FLAGS
  // An insert runs its boundary pass first and admits the words of both
  // passes there, held for the start pass. A delete runs its start pass
  // first, so that the start entry's leaf is repaired from its own
  // siblings as a one-leaf delete would be, and each pass is admitted on
  // its own path.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bound_pass_q <= 1'b0;
      bound_done_q <= 1'b0;
      split_q      <= 1'b0;
      held_q       <= 1'b0;
    end else if (clear_i) begin
      bound_pass_q <= 1'b0;
      bound_done_q <= 1'b0;
      split_q      <= 1'b0;
      held_q       <= 1'b0;
    end else begin
      if (two_leaf_i) begin
        bound_pass_q <= 1'b1;
      end else if (split_i) begin
        split_q <= 1'b1;
      end else if (pass_end_i && remove_i) begin
        bound_pass_q <= 1'b1;
      end else if (pass_end_i) begin
        bound_pass_q <= 1'b0;
        bound_done_q <= 1'b1;
      end
      if (admitted_i && bound_pass_q && !remove_i) begin
        held_q <= 1'b1;
      end else if (release_i) begin
        held_q <= 1'b0;
      end
    end
  end

  // PASS KEY
  assign key_addr_o        = bound_pass_q ? bound_i : start_i;
  assign key_len_o         = bound_pass_q ? '0 : len_i;
  assign key_bound_valid_o = bound_valid_i && !bound_pass_q && !split_q;

  assign bound_pass_o      = bound_pass_q;
  assign bound_done_o      = bound_done_q;
  assign split_o           = split_q;
  assign held_o            = held_q;
  assign more_o            = remove_i ? split_q && !bound_pass_q && bound_valid_i : bound_pass_q;

  // ASSERTIONS
  // Lint reads the reset in disable iff as a synchronous use of rst_n.
  // verilator lint_off SYNCASYNCNET
`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) !(two_leaf_i && split_i))
  else $error("hem_pass_seq: insert and delete passes decided together");

  assert property (@(posedge clk) disable iff (!rst_n) two_leaf_i |-> !remove_i)
  else $error("hem_pass_seq: two-leaf insert pass for a delete");

  assert property (@(posedge clk) disable iff (!rst_n) split_i |-> remove_i && !split_q)
  else $error("hem_pass_seq: delete split twice");

  assert property (@(posedge clk) disable iff (!rst_n) held_o |-> !remove_i)
  else $error("hem_pass_seq: words held across the passes of a delete");

  assert property (@(posedge clk) disable iff (!rst_n) !(bound_pass_q && bound_done_q))
  else $error("hem_pass_seq: boundary pass both running and done");

  assert property (@(posedge clk) disable iff (!rst_n) pass_end_i |-> more_o)
  else $error("hem_pass_seq: pass ended with none to follow");

  assert property (@(posedge clk) disable iff (!rst_n) bound_pass_q && remove_i |-> split_q)
  else $error("hem_pass_seq: boundary pass of a delete not split");
`endif
  // verilator lint_on SYNCASYNCNET

endmodule
