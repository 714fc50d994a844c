// Splits, tree full and node words per class of an insert, from both captured paths.
module hem_split_plan
  import hem_pkg::*;
#(
    parameter hem_cfg_t CFG = HEM_CFG_FULL
) (
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic                                       start_i,
    input  logic                                       tree_i,        // valid root, tree command
    input  logic                                       family_i,
    input  logic              [         STAGE_W-1:0]   root_stage_i,
    input  logic                                       same_leaf_i,   // one leaf takes both entries
    input  logic              [         COUNT_W:0]     leaf_count_i,  // that leaf after its edit
    input  logic                                       add_start_i,
    input  logic                                       add_bound_i,
    input  hem_node_t         [1:0][MAX_STAGES-1:0]    node_i,
    input  logic              [1:0][MAX_STAGES-1:0][PTR_W-1:0] ptr_i,
    output logic                                       valid_o,
    output logic              [      MAX_STAGES-1:0]   split_o,       // start path, both entries
    output logic              [      MAX_STAGES-1:0]   bound_split_o, // boundary path, applied first
    output logic                                       root_split_o,
    output logic                                       tree_full_o,
    output logic                                       alloc_o,
    output logic              [NUM_CLASSES-1:0][2:0]   count_o,
    output logic              [NUM_CLASSES-1:0][2:0]   shadow_o
);

  localparam int unsigned LEAF_STAGE = CFG.stages - 1;

  // FULL NODES
  // An internal node splits only when it is full and the node below it on
  // the same path splits, so each pass is a chain of ANDs from the leaf.
  // The boundary goes in first. A node that the boundary split leaves two
  // halves with room, and one it only grew gives the start path one less.
  logic [MAX_STAGES-1:0] on_path;
  logic [MAX_STAGES-1:0] shared;
  logic [MAX_STAGES-1:0] full0;
  logic [MAX_STAGES-1:0] full0_grown;
  logic [MAX_STAGES-1:0] full1;
  logic [MAX_STAGES-1:0] split0;
  logic [MAX_STAGES-1:0] split1;
  logic                  root_split;
  logic                  two_pass;
  logic [COUNT_W-1:0]    max_count;

  assign two_pass  = tree_i && !same_leaf_i && add_bound_i;
  assign max_count = COUNT_W'(max_entries(CFG, family_i));

  always_comb begin
    for (int unsigned stage = 0; stage < MAX_STAGES; stage++) begin
      on_path[stage] = tree_i && stage < CFG.stages && STAGE_W'(stage) >= root_stage_i;
      shared[stage] = ptr_i[0][stage] == ptr_i[1][stage];
      full0[stage] = node_i[0][stage].count >= max_count;
      full0_grown[stage] = {1'b0, node_i[0][stage].count} + 1'b1 >= {1'b0, max_count};
      full1[stage] = node_i[1][stage].count >= max_count;
    end

    split1 = '0;
    split0 = '0;
    split1[LEAF_STAGE] = two_pass && full1[LEAF_STAGE];
    if (same_leaf_i) begin
      split0[LEAF_STAGE] = tree_i && 32'(leaf_count_i) > max_entries(CFG, family_i);
    end else begin
      split0[LEAF_STAGE] = tree_i && add_start_i && full0[LEAF_STAGE];
    end
    for (int stage = int'(LEAF_STAGE) - 1; stage >= 0; stage--) begin
      logic grown;
      grown = two_pass && shared[stage] && split1[stage+1];
      split1[stage] = on_path[stage] && split1[stage+1] && full1[stage];
      split0[stage] = on_path[stage] && split0[stage+1] && !(two_pass && shared[stage] && split1[stage])
          && (grown ? full0_grown[stage] : full0[stage]);
    end

    root_split = 1'b0;
    for (int unsigned stage = 0; stage < MAX_STAGES; stage++) begin
      if (STAGE_W'(stage) == root_stage_i && (split0[stage] || split1[stage])) begin
        root_split = 1'b1;
      end
    end
  end

  // WORDS PER CLASS
  // Both halves of a split are popped, and one of them stands in for the
  // word it replaces, so it counts as shadow. A new root is growth.
  logic [NUM_CLASSES-1:0][2:0] count;
  logic [NUM_CLASSES-1:0][2:0] shadow;

  always_comb begin
    count  = '0;
    shadow = '0;
    for (int unsigned stage = 0; stage < MAX_STAGES; stage++) begin
      if (stage < CFG.stages) begin
        count[class_of(family_i, stage)] = 3'(2 * (32'(split0[stage]) + 32'(split1[stage])));
        shadow[class_of(family_i, stage)] = 3'(32'(split0[stage]) + 32'(split1[stage]));
      end
    end
    for (int unsigned stage = 1; stage < MAX_STAGES; stage++) begin
      if (root_split && STAGE_W'(stage) == root_stage_i) begin
        count[class_of(family_i, stage-1)] = 3'd1;
      end
    end
  end

  logic root_at_top;

  assign root_at_top = 32'(root_stage_i) <= first_stage(CFG, family_i);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_o <= 1'b0;
    end else begin
      valid_o <= start_i;
    end
  end

  always_ff @(posedge clk) begin
    if (start_i) begin
      split_o       <= split0;
      bound_split_o <= split1;
      root_split_o  <= root_split;
      tree_full_o   <= root_split && root_at_top;
      alloc_o       <= |{split0, split1};
      count_o       <= count;
      shadow_o      <= shadow;
    end
  end

  // Only the counts of the path nodes are judged here.
  logic unused_nodes;
  assign unused_nodes = ^node_i;

  // ASSERTIONS
  // Lint reads the reset in disable iff as a synchronous use of rst_n.
  // verilator lint_off SYNCASYNCNET
`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) start_i |-> (split0 & ~on_path) == '0)
  else $error("hem_split_plan: split above the root");

  assert property (@(posedge clk) disable iff (!rst_n)
      start_i && same_leaf_i |-> split1 == '0)
  else $error("hem_split_plan: boundary pass planned for a shared leaf");

  assert property (@(posedge clk) disable iff (!rst_n) start_i |-> (split0 & split1 & shared) == '0)
  else $error("hem_split_plan: one node split by both entries");
`endif
  // verilator lint_on SYNCASYNCNET

endmodule
