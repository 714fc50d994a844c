// Word pops of an admitted command, two in flight, into the pointers the cascade links.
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

  localparam int unsigned IN_FLIGHT = 2;  // pops asked for and not yet answered

  // A pop is answered two cycles after it is asked for and the allocator
  // takes one in every cycle, so a second pop goes out before the first is
  // answered. Answers come in the order the pops were asked for.
  typedef struct packed {
    logic                  one;
    logic [MAX_STAGES-1:0] left;
    logic [MAX_STAGES-1:0] right;
    logic                  root;
  } pick_t;

  logic                  pop_one_q;
  logic [MAX_STAGES-1:0] pop_left_q;
  logic [MAX_STAGES-1:0] pop_right_q;
  logic                  pop_root_q;
  logic                  pop_any;

  assign pop_any = pop_one_q || pop_left_q != '0 || pop_right_q != '0 || pop_root_q;

  // NEXT WORD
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

  // POPS LEFT TO ASK FOR
  logic [1:0] flight_q;  // pops in flight
  logic       answer;

  assign answer = flight_q != '0 && pop_done_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pop_one_q   <= 1'b0;
      pop_left_q  <= '0;
      pop_right_q <= '0;
      pop_root_q  <= 1'b0;
    end else if (admit_done_i) begin
      pop_one_q   <= admit_ok_i && one_i;
      pop_left_q  <= admit_ok_i ? split_i | borrow_i | merge_i : '0;
      pop_right_q <= admit_ok_i ? split_i | borrow_i : '0;
      pop_root_q  <= admit_ok_i && root_split_i;
    end else if (decide_i) begin
      pop_one_q   <= decide_one_i;
      pop_left_q  <= decide_split_i;
      pop_right_q <= decide_split_i;
      pop_root_q  <= decide_root_i;
    end else if (pop_valid_o) begin
      pop_one_q   <= pop_one_q && !pick_one;
      pop_left_q  <= pop_left_q & ~pick_left;
      pop_right_q <= pop_right_q & ~pick_right;
      pop_root_q  <= pop_root_q && !pick_root;
    end
  end

  // POPS IN FLIGHT
  pick_t [IN_FLIGHT-1:0] held_q;  // oldest first
  pick_t                 pick;
  pick_t                 head;

  assign pick = '{one: pick_one, left: pick_left, right: pick_right, root: pick_root};
  assign head = held_q[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_q <= '0;
    end else if (admit_done_i || decide_i) begin
      flight_q <= '0;
    end else begin
      flight_q <= flight_q + 2'(pop_valid_o) - 2'(answer);
    end
  end

  always_ff @(posedge clk) begin
    if (answer) begin
      held_q[0] <= held_q[1];
    end
    if (pop_valid_o) begin
      held_q[1'(flight_q-2'(answer))] <= pick;
    end
  end

  // POPPED WORDS
  always_ff @(posedge clk) begin
    if (answer) begin
      if (head.one) begin
        one_ptr_o <= pop_ptr_i;
      end
      for (int unsigned stage = 0; stage < MAX_STAGES; stage++) begin
        if (head.left[stage]) begin
          left_ptr_o[stage] <= pop_ptr_i;
        end
        if (head.right[stage]) begin
          right_ptr_o[stage] <= pop_ptr_i;
        end
      end
      if (head.root) begin
        new_root_ptr_o <= pop_ptr_i;
      end
    end
  end

  assign one_done_o  = answer && head.one;
  assign pop_valid_o = active_i && pop_any && 32'(flight_q) < IN_FLIGHT;
  assign pop_class_o = pick_class;
  assign idle_o      = flight_q == '0 && !pop_any;

  // ASSERTIONS
  // Lint reads the reset in disable iff as a synchronous use of rst_n.
  // verilator lint_off SYNCASYNCNET
`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) 32'(flight_q) <= IN_FLIGHT)
  else $error("hem_pop_seq: more than %0d pops in flight", IN_FLIGHT);

  assert property (@(posedge clk) disable iff (!rst_n) pop_done_i |-> flight_q != '0)
  else $error("hem_pop_seq: pop answered with none in flight");

  assert property (@(posedge clk) disable iff (!rst_n) admit_done_i || decide_i |-> flight_q == '0)
  else $error("hem_pop_seq: pops loaded with pops in flight");

  assert property (@(posedge clk) disable iff (!rst_n) pop_valid_o |-> $onehot(
      {pick_one, pick_left, pick_right, pick_root}
  ))
  else $error("hem_pop_seq: pop of no word or of two");

  assert property (@(posedge clk) disable iff (!rst_n) !(admit_done_i && decide_i))
  else $error("hem_pop_seq: pops set by admission and decision at once");
`endif
  // verilator lint_on SYNCASYNCNET

endmodule
