// Deleted entries and boundaries held in internal nodes, and the leaf they leave.
module hem_internal_fix
  import hem_pkg::*;
#(
    parameter hem_cfg_t CFG = HEM_CFG_FULL
) (
    input logic clk,
    input logic rst_n,
    input logic decide_i,  // decision inputs final (decide state or the plan's last cycle)
    input logic remove_i,
    input logic [CODE_W-1:0] len_i,
    input logic bound_pass_i,
    input logic bound_done_i,
    input logic bound_valid_i,
    input logic inner_match_i,  // lane 0 matched its entry above the leaf
    input logic [1:0][MAX_STAGES-1:0] path_seen_i,
    input logic [1:0][MAX_STAGES-1:0] path_match_i,
    input logic [1:0][MAX_STAGES-1:0][COUNT_W:0] path_index_i,
    input logic [1:0][MAX_STAGES-1:0][PTR_W-1:0] path_ptr_i,
    input hem_node_t [1:0][MAX_STAGES-1:0] path_node_i,
    input logic [COUNT_W:0] edited_count_i,  // leaf after the edit
    input hem_entry_t [MAX_ENTRIES+1:0] edited_entries_i,
    output logic inner_delete_o,
    output logic [STAGE_W-1:0] inner_stage_o,
    output hem_value_t inner_under_o,  // covering route of the deleted entry
    output logic inner_left_o,
    output logic bound_inner_o,
    output logic bound_shared_o,  // node also on lane 0's path
    output logic [STAGE_W-1:0] bound_stage_o,
    output logic bound_last_o,
    output logic bound_adjacent_o,
    output logic [COUNT_W:0] new_count_o,  // leaf after the edit, successor taken out
    output hem_entry_t [MAX_ENTRIES+1:0] new_entries_o,
    output hem_node_t inner_node_o,
    output hem_node_t new_leaf_o
);

  localparam int unsigned LEAF_STAGE = CFG.stages - 1;

  // INTERNAL ENTRY OF A DELETE
  // A deleted start entry held above the leaf is replaced by its successor,
  // the first entry of the leaf that lane 0 reaches, since the probe passes
  // to the right of it and then down the leftmost children.
  logic                     inner_delete;
  logic       [STAGE_W-1:0] inner_stage;
  logic       [  COUNT_W:0] inner_slot;
  hem_value_t               inner_under;  // covering route of the deleted entry
  logic       [ CODE_W-1:0] inner_len;  // value length of the deleted entry
  logic                     inner_left;
  logic                     inner_keep;  // shared boundary above the leaf counts down
  logic                     inner_keep_q;

  assign inner_delete = remove_i && inner_match_i;

  always_comb begin
    inner_stage = '0;
    inner_slot  = '0;
    inner_under = '0;
    inner_len   = '0;
    for (int unsigned stage = 0; stage < LEAF_STAGE; stage++) begin
      if (path_seen_i[0][stage] && path_match_i[0][stage]) begin
        inner_stage = STAGE_W'(stage);
        inner_slot  = path_index_i[0][stage] - 1'b1;
      end
    end
    for (int unsigned j = 0; j < MAX_ENTRIES; j++) begin
      if ((COUNT_W + 1)'(j) == inner_slot) begin
        inner_under = path_node_i[0][inner_stage].entries[j].aux;
        inner_len   = path_node_i[0][inner_stage].entries[j].value.len;
      end
    end
  end

  // Entries at s that come before {s, L} (starts of covering routes, the
  // boundary of a route ending at s-1) sit in its left subtree, which no
  // probe reads. They carry the value at s, so they need a rewrite whenever
  // the deleted route holds it.
  assign inner_left = inner_len == len_i;

  // The boundary pass of a split delete finds {e+1, 0} as lane 0's own
  // entry. With other routes still ending at e it keeps its place and counts
  // down, and otherwise it goes as a start entry does, to its successor.
  // The decision rewrites the entry in lane 0's buffer, so the choice is
  // kept from then on.
  assign inner_keep = decide_i ?
      inner_delete && bound_pass_i && inner_under != VALUE_W'(1) : inner_keep_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inner_keep_q <= 1'b0;
    end else if (decide_i) begin
      inner_keep_q <= inner_keep;
    end
  end

  // BOUNDARY IN AN INTERNAL NODE
  // Lane 1 finds a boundary held above the leaves. An insert adds one to its
  // count in place. A delete takes one from it, or, when it ends no other
  // route, gives its place to its predecessor, the last entry of lane 0's
  // leaf. The node need not lie on lane 0's path, since lane 0 leaves lane
  // 1's path wherever a separator falls between s and e+1. Such a node is
  // kept apart from lane 0's buffer, which the cascade rebuilds.
  logic                     bound_inner;
  logic                     bound_shared;  // node also on lane 0's path
  logic       [STAGE_W-1:0] bound_stage;
  logic       [  COUNT_W:0] bound_slot;
  hem_node_t                bound_node;
  hem_entry_t               bound_entry;
  logic                     bound_last;

  always_comb begin
    bound_inner  = 1'b0;
    bound_shared = 1'b0;
    bound_stage  = '0;
    bound_slot   = '0;
    bound_entry  = '0;
    for (int unsigned stage = 0; stage < LEAF_STAGE; stage++) begin
      if (path_seen_i[1][stage] && path_match_i[1][stage]) begin
        bound_inner  = bound_valid_i && !bound_done_i;
        bound_shared = path_seen_i[0][stage] && path_ptr_i[0][stage] == path_ptr_i[1][stage];
        bound_stage  = STAGE_W'(stage);
        bound_slot   = path_index_i[1][stage] - 1'b1;
      end
    end
    bound_node = bound_shared ? path_node_i[0][bound_stage] : path_node_i[1][bound_stage];
    for (int unsigned j = 0; j < MAX_ENTRIES; j++) begin
      if ((COUNT_W + 1)'(j) == bound_slot) begin
        bound_entry = bound_node.entries[j];
      end
    end
  end

  assign bound_last = remove_i && bound_entry.aux == VALUE_W'(1);

  // The last entry of lane 0's leaf is the boundary's predecessor only when
  // lane 0 takes the child just left of the boundary and then the rightmost
  // child at every level below it.
  logic bound_adjacent;

  always_comb begin
    bound_adjacent = bound_shared && path_index_i[0][bound_stage] == bound_slot;
    for (int unsigned stage = 0; stage < LEAF_STAGE; stage++) begin
      if (STAGE_W'(stage) > bound_stage && path_seen_i[0][stage] &&
          path_index_i[0][stage] != (COUNT_W + 1)'(path_node_i[0][stage].count)) begin
        bound_adjacent = 1'b0;
      end
    end
  end

  // The decision rewrites the node in lane 0's buffer, so whether the leaf
  // gave up its last entry is kept from then on.
  logic take_last;
  logic take_last_q;

  assign take_last = decide_i ? bound_inner && bound_last : take_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_last_q <= 1'b0;
    end else if (decide_i) begin
      take_last_q <= bound_inner && bound_last;
    end
  end

  // The successor of a deleted internal entry, or the predecessor of a
  // removed internal boundary, leaves the leaf and takes the entry's slot.
  logic       [      COUNT_W:0] new_count;
  hem_entry_t [MAX_ENTRIES+1:0] new_entries;
  hem_node_t                    inner_node;
  hem_entry_t                   last_entry;
  hem_entry_t                   bound_kept;

  always_comb begin
    last_entry = '0;
    for (int unsigned j = 0; j < MAX_ENTRIES; j++) begin
      if ((COUNT_W + 1)'(j) + 1'b1 == edited_count_i) begin
        last_entry = edited_entries_i[j];
      end
    end
    bound_kept     = bound_entry;
    bound_kept.aux = remove_i ? bound_entry.aux - 1'b1 : bound_entry.aux + 1'b1;

    new_count      = edited_count_i;
    new_entries    = edited_entries_i;
    if (inner_delete && !inner_keep) begin
      new_count = edited_count_i - 1'b1;
      for (int unsigned j = 0; j < MAX_ENTRIES + 2; j++) begin
        new_entries[j] = j + 1 < MAX_ENTRIES + 2 ? edited_entries_i[j+1<MAX_ENTRIES+2?j+1 : 0] : '0;
      end
    end else if (take_last) begin
      new_count = edited_count_i - 1'b1;
      for (int unsigned j = 0; j < MAX_ENTRIES + 2; j++) begin
        if ((COUNT_W + 1)'(j) + 1'b1 == edited_count_i) begin
          new_entries[j] = '0;
        end
      end
    end

    inner_node = inner_delete ? path_node_i[0][inner_stage] : bound_node;
    for (int unsigned j = 0; j < MAX_ENTRIES; j++) begin
      if (inner_delete && (COUNT_W + 1)'(j) == inner_slot) begin
        inner_node.entries[j] = edited_entries_i[0];
        if (inner_keep) begin
          inner_node.entries[j]     = path_node_i[0][inner_stage].entries[j];
          inner_node.entries[j].aux = inner_under - 1'b1;
        end
      end
      if (!inner_delete && (COUNT_W + 1)'(j) == bound_slot) begin
        inner_node.entries[j] = bound_last ? last_entry : bound_kept;
      end
    end
  end

  hem_node_t new_leaf;

  always_comb begin
    new_leaf.count    = new_count[COUNT_W-1:0];
    new_leaf.children = '0;
    for (int unsigned j = 0; j < MAX_ENTRIES; j++) begin
      new_leaf.entries[j] = new_entries[j];
    end
  end

  assign inner_delete_o   = inner_delete;
  assign inner_stage_o    = inner_stage;
  assign inner_under_o    = inner_under;
  assign inner_left_o     = inner_left;
  assign bound_inner_o    = bound_inner;
  assign bound_shared_o   = bound_shared;
  assign bound_stage_o    = bound_stage;
  assign bound_last_o     = bound_last;
  assign bound_adjacent_o = bound_adjacent;
  assign new_count_o      = new_count;
  assign new_entries_o    = new_entries;
  assign inner_node_o     = inner_node;
  assign new_leaf_o       = new_leaf;

  // ASSERTIONS
  // Lint reads the reset in disable iff as a synchronous use of rst_n.
  // verilator lint_off SYNCASYNCNET
`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) bound_adjacent |-> bound_shared)
  else $error("hem_internal_fix: boundary predecessor taken from a leaf off its path");

  assert property (@(posedge clk) disable iff (!rst_n)
      decide_i && inner_delete |-> path_seen_i[0][inner_stage] && path_match_i[0][inner_stage])
  else $error("hem_internal_fix: deleted internal entry not on lane 0's path");

  // The choices made at the decision hold until the next one.
  assert property (@(posedge clk) disable iff (!rst_n) !decide_i |=> $stable(
      inner_keep_q
  ) && $stable(
      take_last_q
  ))
  else $error("hem_internal_fix: kept choice changed outside the decision");
`endif
  // verilator lint_on SYNCASYNCNET

endmodule
