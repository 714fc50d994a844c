// Sibling reads, borrows, merges and root shrink of a delete that leaves its leaf underfull.
module hem_merge_plan
  import hem_pkg::*;
#(
    parameter hem_cfg_t CFG = HEM_CFG_FULL
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        tree_i,        // delete in a valid tree
    input  logic                                        family_i,
    input  logic              [          STAGE_W-1:0]   root_stage_i,
    input  logic              [          COUNT_W:0]     leaf_count_i,  // leaf after the edit
    input  hem_node_t         [       MAX_STAGES-1:0]   node_i,        // path nodes
    input  hem_node_t         [       MAX_STAGES-1:0]   sibling_i,     // valid once read
    output logic              [       MAX_STAGES-1:0]   read_o,        // siblings to read
    output logic              [       MAX_STAGES-1:0]   borrow_o,
    output logic              [       MAX_STAGES-1:0]   merge_o,
    output logic                                        shrink_o,      // root left empty
    output logic              [NUM_CLASSES-1:0][2:0]    count_o
);

  localparam int unsigned LEAF_STAGE = CFG.stages - 1;

  // A merge takes one entry from the parent, so the parent underflows in
  // turn only when it held exactly the minimum. Those are the only levels
  // whose sibling can be needed, and they are read in advance.
  logic [COUNT_W-1:0] min_count;

  assign min_count = COUNT_W'(min_entries(CFG, family_i));

  always_comb begin
    logic [MAX_STAGES-1:0] under;

    read_o   = '0;
    borrow_o = '0;
    merge_o  = '0;
    shrink_o = 1'b0;
    under    = '0;

    under[LEAF_STAGE] = tree_i && STAGE_W'(LEAF_STAGE) != root_stage_i &&
        leaf_count_i < (COUNT_W + 1)'(min_count);
    read_o[LEAF_STAGE] = under[LEAF_STAGE];
    for (int stage = int'(LEAF_STAGE) - 1; stage >= 0; stage--) begin
      read_o[stage] = read_o[stage+1] && STAGE_W'(stage) > root_stage_i &&
          node_i[stage].count == min_count;
    end

    // A borrow needs both halves at the minimum after the separator moves,
    // so it takes 2m entries between the node and its sibling. A leaf can be
    // two under the minimum, because a delete may drop its boundary too.
    for (int stage = int'(LEAF_STAGE); stage >= 1; stage--) begin
      logic [COUNT_W:0] own;
      own = 32'(stage) == LEAF_STAGE ? leaf_count_i : (COUNT_W + 1)'(min_count) - 1'b1;
      if (under[stage]) begin
        if (own + (COUNT_W + 1)'(sibling_i[stage].count) >= 2 * (COUNT_W + 1)'(min_count)) begin
          borrow_o[stage] = 1'b1;
        end else begin
          merge_o[stage] = 1'b1;
          if (STAGE_W'(stage - 1) == root_stage_i) begin
            shrink_o = node_i[stage-1].count == COUNT_W'(1);
          end else begin
            under[stage-1] = node_i[stage-1].count == min_count;
          end
        end
      end
    end
  end

  // Every word popped here stands in for a word that the command unlinks.
  always_comb begin
    count_o = '0;
    for (int unsigned stage = 0; stage < MAX_STAGES; stage++) begin
      if (stage < CFG.stages) begin
        count_o[class_of(family_i, stage)] = 3'(2 * 32'(borrow_o[stage]) + 32'(merge_o[stage]));
      end
    end
  end

  // ASSERTIONS
  // Lint reads the reset in disable iff as a synchronous use of rst_n.
  // verilator lint_off SYNCASYNCNET
`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) ((borrow_o | merge_o) & ~read_o) == '0)
  else $error("hem_merge_plan: sibling used that was not read");

  assert property (@(posedge clk) disable iff (!rst_n) (borrow_o & merge_o) == '0)
  else $error("hem_merge_plan: borrow and merge at one level");
`endif
  // verilator lint_on SYNCASYNCNET

  // Only the counts of the nodes are judged. The clock and reset serve the
  // assertions only.
  logic unused_nodes;
  assign unused_nodes = ^{node_i, sibling_i, clk, rst_n};

endmodule
