// Word pops of an admitted command, one at a time, into the pointers the cascade links.
module hem_pop_seq
  import hem_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic admit_done_i,  // admission answered
    input logic admit_ok_i,
    input logic decide_i,  // decision that pops without admission
    input logic decide_one_i,  // words of the decision
    input logic [MAX_STAGES-1:0] decide_split_i,
    input logic decide_root_i,
    input logic one_i,  // words of the admission
    input logic [MAX_STAGES-1:0] split_i,
    input logic [MAX_STAGES-1:0] borrow_i,
    input logic [MAX_STAGES-1:0] merge_i,
    input logic root_split_i,
    input logic active_i,  // engine in its pop state
    input logic family_i,
    input logic [CLASS_W-1:0] one_class_i,
    input logic [STAGE_W-1:0] new_root_stage_i,
    output logic pop_valid_o,
    output logic [CLASS_W-1:0] pop_class_o,
    input logic pop_done_i,
    input logic [PTR_W-1:0] pop_ptr_i,
    output logic idle_o,  // no pop left or in flight
    output logic one_done_o,  // the single word arrived
    output logic [PTR_W-1:0] one_ptr_o,
    output logic [MAX_STAGES-1:0][PTR_W-1:0] left_ptr_o,
    output logic [MAX_STAGES-1:0][PTR_W-1:0] right_ptr_o,
    output logic [PTR_W-1:0] new_root_ptr_o
);

  logic                  pop_one_q;
  logic [MAX_STAGES-1:0] pop_left_q;
  logic [MAX_STAGES-1:0] pop_right_q;
  logic                  pop_root_q;
  logic                  pop_busy_q;
  logic                  pop_any;

  assign pop_any = pop_one_q || pop_left_q != '0 || pop_right_q != '0 || pop_root_q;

  // NEXT POP
  // The single word of a new leaf or overflow entry, then both halves of
  // every split, then the new root.
  logic                  pick_one;
  logic [MAX_STAGES-1:0] pick_left;
  logic [MAX_STAGES-1:0] pick_right;
  logic                  pick_root;
  logic [   CLASS_W-1:0] pick_class;

  always_comb begin
    logic found;
    pick_one   = 1'b0;
    pick_left  = '0;
    pick_right = '0;
    pick_root  = 1'b0;
    pick_class = one_class_i;
    found      = 1'b0;
    if (pop_one_q) begin
      pick_one = 1'b1;
      found    = 1'b1;
    end
    for (int stage = MAX_STAGES - 1; stage >= 0; stage--) begin
      if (!found && pop_left_q[stage]) begin
        pick_left[stage] = 1'b1;
        pick_class = CLASS_W'(class_of(family_i, unsigned'(stage)));
        found = 1'b1;
      end
    end
    for (int stage = MAX_STAGES - 1; stage >= 0; stage--) begin
      if (!found && pop_right_q[stage]) begin
        pick_right[stage] = 1'b1;
        pick_class = CLASS_W'(class_of(family_i, unsigned'(stage)));
        found = 1'b1;
      end
    end
    if (!found && pop_root_q) begin
      pick_root  = 1'b1;
      pick_class = CLASS_W'(class_of(family_i, 32'(new_root_stage_i)));
    end
  end

  // POPS LEFT
  logic                  held_one_q;
  logic [MAX_STAGES-1:0] held_left_q;
  logic [MAX_STAGES-1:0] held_right_q;
  logic                  held_root_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pop_one_q   <= 1'b0;
      pop_left_q  <= '0;
      pop_right_q <= '0;
      pop_root_q  <= 1'b0;
      pop_busy_q  <= 1'b0;
    end else if (admit_done_i) begin
      pop_one_q   <= admit_ok_i && one_i;
      pop_left_q  <= admit_ok_i ? split_i | borrow_i | merge_i : '0;
      pop_right_q <= admit_ok_i ? split_i | borrow_i : '0;
      pop_root_q  <= admit_ok_i && root_split_i;
      pop_busy_q  <= 1'b0;
    end else if (decide_i) begin
      pop_one_q   <= decide_one_i;
      pop_left_q  <= decide_split_i;
      pop_right_q <= decide_split_i;
      pop_root_q  <= decide_root_i;
      pop_busy_q  <= 1'b0;
    end else if (pop_valid_o) begin
      pop_busy_q <= 1'b1;
    end else if (pop_busy_q && pop_done_i) begin
      pop_busy_q  <= 1'b0;
      pop_one_q   <= pop_one_q && !held_one_q;
      pop_left_q  <= pop_left_q & ~held_left_q;
      pop_right_q <= pop_right_q & ~held_right_q;
      pop_root_q  <= pop_root_q && !held_root_q;
    end
  end

  // POPPED WORDS
  always_ff @(posedge clk) begin
    if (pop_valid_o) begin
      held_one_q   <= pick_one;
      held_left_q  <= pick_left;
      held_right_q <= pick_right;
      held_root_q  <= pick_root;
    end
    if (pop_busy_q && pop_done_i) begin
      if (held_one_q) begin
        one_ptr_o <= pop_ptr_i;
      end
      for (int unsigned stage = 0; stage < MAX_STAGES; stage++) begin
        if (held_left_q[stage]) begin
          left_ptr_o[stage] <= pop_ptr_i;
        end
        if (held_right_q[stage]) begin
          right_ptr_o[stage] <= pop_ptr_i;
        end
      end
      if (held_root_q) begin
        new_root_ptr_o <= pop_ptr_i;
      end
    end
  end

  assign one_done_o  = pop_busy_q && pop_done_i && held_one_q;
  assign pop_valid_o = active_i && !pop_busy_q && pop_any;
  assign pop_class_o = pick_class;
  assign idle_o      = !pop_busy_q && !pop_any;

  // ASSERTIONS
  // Lint reads the reset in disable iff as a synchronous use of rst_n.
  // verilator lint_off SYNCASYNCNET
`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid_o |=> !pop_valid_o)
  else $error("hem_pop_seq: pop request longer than one cycle");

  assert property (@(posedge clk) disable iff (!rst_n) pop_valid_o |-> $onehot(
      {pick_one, pick_left, pick_right, pick_root}
  ))
  else $error("hem_pop_seq: pop of no word or of two");

  assert property (@(posedge clk) disable iff (!rst_n) !(admit_done_i && decide_i))
  else $error("hem_pop_seq: pops set by admission and decision at once");
`endif
  // verilator lint_on SYNCASYNCNET

endmodule
