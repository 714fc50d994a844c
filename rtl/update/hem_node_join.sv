// Merge of an underfull node with a sibling, or a borrow from it, and the parent rewrite.
module hem_node_join
  import hem_pkg::*;
#(
    parameter hem_cfg_t CFG = HEM_CFG_FULL
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   start_i,
    input  logic                   family_i,
    input  logic                   borrow_i,       // redistribute, else merge
    input  hem_node_t              node_i,         // the underfull node
    input  hem_node_t              sibling_i,
    input  hem_node_t              parent_i,
    input  logic     [COUNT_W:0]   index_i,        // child slot of node_i in the parent
    input  logic     [  PTR_W-1:0] first_ptr_i,    // merged node or left half
    input  logic     [  PTR_W-1:0] second_ptr_i,   // right half of a borrow
    output logic                   nodes_done_o,
    output hem_node_t              first_o,
    output hem_node_t              second_o,
    output logic                   parent_done_o,
    output hem_node_t              parent_o
);

  // Both nodes together never exceed two full nodes of the wider family.
  localparam int unsigned FULL = (CFG.fanout4 > CFG.fanout6 ? CFG.fanout4 : CFG.fanout6) - 1;
  localparam int unsigned WIDE = 2 * FULL + 1;
  localparam int unsigned WIDE_CHILDREN = 2 * FULL + 2;
  localparam int unsigned POS_W = COUNT_W + 2;

  typedef logic [POS_W-1:0] pos_t;

  // PIPELINE VALIDS
  logic wide_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wide_valid_q  <= 1'b0;
      nodes_done_o  <= 1'b0;
      parent_done_o <= 1'b0;
    end else begin
      wide_valid_q  <= start_i;
      nodes_done_o  <= wide_valid_q;
      parent_done_o <= nodes_done_o;
    end
  end

  // STAGE 1: LEFT, SEPARATOR AND RIGHT IN ONE WIDE NODE
  // The sibling is on the left unless the node is its parent's first child.
  logic                    sibling_left;
  hem_node_t               left;
  hem_node_t               right;
  hem_entry_t              separator;
  logic      [COUNT_W:0]   separator_index;

  assign sibling_left    = index_i != '0;
  assign left            = sibling_left ? sibling_i : node_i;
  assign right           = sibling_left ? node_i : sibling_i;
  assign separator_index = sibling_left ? index_i - 1'b1 : index_i;

  always_comb begin
    separator = '0;
    for (int unsigned j = 0; j < MAX_ENTRIES; j++) begin
      if ((COUNT_W + 1)'(j) == separator_index) begin
        separator = parent_i.entries[j];
      end
    end
  end

  pos_t                                     wide_count_q;
  hem_entry_t [         WIDE-1:0]           wide_entries_q;
  logic       [WIDE_CHILDREN-1:0][PTR_W-1:0] wide_children_q;
  logic                                     borrow_q;
  logic       [      COUNT_W:0]             separator_index_q;
  hem_node_t                                parent_q;

  always_ff @(posedge clk) begin
    if (start_i) begin
      for (int unsigned j = 0; j < WIDE; j++) begin
        hem_entry_t entry;
        entry = '0;
        if (pos_t'(j) < pos_t'(left.count)) begin
          entry = j < MAX_ENTRIES ? left.entries[j < MAX_ENTRIES ? j : 0] : '0;
        end else if (pos_t'(j) == pos_t'(left.count)) begin
          entry = separator;
        end else begin
          for (int unsigned k = 0; k < MAX_ENTRIES; k++) begin
            if (pos_t'(j) == pos_t'(left.count) + pos_t'(k) + 1'b1) begin
              entry = right.entries[k];
            end
          end
        end
        wide_entries_q[j] <= entry;
      end
      for (int unsigned j = 0; j < WIDE_CHILDREN; j++) begin
        logic [PTR_W-1:0] child;
        child = '0;
        if (pos_t'(j) <= pos_t'(left.count)) begin
          child = j < MAX_CHILDREN ? left.children[j < MAX_CHILDREN ? j : 0] : '0;
        end else begin
          for (int unsigned k = 0; k < MAX_CHILDREN; k++) begin
            if (pos_t'(j) == pos_t'(left.count) + pos_t'(k) + 1'b1) begin
              child = right.children[k];
            end
          end
        end
        wide_children_q[j] <= child;
      end
      wide_count_q      <= pos_t'(left.count) + pos_t'(right.count) + 1'b1;
      borrow_q          <= borrow_i;
      separator_index_q <= separator_index;
      parent_q          <= parent_i;
    end
  end

  // STAGE 2: MERGED NODE OR TWO HALVES
  // A merge keeps every entry in the first node and stores no second one.
  pos_t       left_count;
  pos_t       right_count;
  hem_node_t  left_half;
  hem_node_t  right_half;
  hem_entry_t median;

  assign left_count  = borrow_q ? (wide_count_q - 1'b1) >> 1 : wide_count_q;
  assign right_count = wide_count_q - 1'b1 - left_count;

  hem_node_halves #(
      .WIDE         (WIDE),
      .WIDE_CHILDREN(WIDE_CHILDREN),
      .POS_W        (POS_W)
  ) u_halves (
      .entries_i    (wide_entries_q),
      .children_i   (wide_children_q),
      .left_count_i (left_count),
      .right_count_i(right_count),
      .left_o       (left_half),
      .right_o      (right_half),
      .median_o     (median)
  );

  hem_entry_t median_q;
  logic       borrow_out_q;
  logic [COUNT_W:0] separator_out_q;
  hem_node_t  parent_held_q;

  always_ff @(posedge clk) begin
    if (wide_valid_q) begin
      first_o         <= left_half;
      second_o        <= borrow_q ? right_half : '0;
      median_q        <= median;
      borrow_out_q    <= borrow_q;
      separator_out_q <= separator_index_q;
      parent_held_q   <= parent_q;
    end
  end

  // STAGE 3: PARENT
  // A borrow replaces the separator and both child pointers. A merge drops
  // the separator and the right child, and points the left child at the
  // merged node.
  always_ff @(posedge clk) begin
    if (nodes_done_o) begin
      parent_o <= parent_held_q;
      if (borrow_out_q) begin
        for (int unsigned j = 0; j < MAX_ENTRIES; j++) begin
          if ((COUNT_W + 1)'(j) == separator_out_q) begin
            parent_o.entries[j] <= median_q;
          end
        end
        for (int unsigned j = 0; j < MAX_CHILDREN; j++) begin
          if ((COUNT_W + 1)'(j) == separator_out_q) begin
            parent_o.children[j] <= first_ptr_i;
          end else if ((COUNT_W + 1)'(j) == separator_out_q + 1'b1) begin
            parent_o.children[j] <= second_ptr_i;
          end
        end
      end else begin
        parent_o.count <= parent_held_q.count - 1'b1;
        for (int unsigned j = 0; j < MAX_ENTRIES; j++) begin
          if ((COUNT_W + 1)'(j) >= separator_out_q) begin
            parent_o.entries[j] <= j + 1 < MAX_ENTRIES && COUNT_W'(j + 1) < parent_held_q.count ?
                parent_held_q.entries[j + 1 < MAX_ENTRIES ? j + 1 : 0] : '0;
          end
        end
        for (int unsigned j = 0; j < MAX_CHILDREN; j++) begin
          if ((COUNT_W + 1)'(j) == separator_out_q) begin
            parent_o.children[j] <= first_ptr_i;
          end else if ((COUNT_W + 1)'(j) > separator_out_q) begin
            parent_o.children[j] <= j + 1 < MAX_CHILDREN && COUNT_W'(j + 1) <= parent_held_q.count ?
                parent_held_q.children[j + 1 < MAX_CHILDREN ? j + 1 : 0] : '0;
          end
        end
      end
    end
  end

  // The family serves the assertions only.
  logic unused_family;
  assign unused_family = family_i;

  // ASSERTIONS
  // Lint reads the reset in disable iff as a synchronous use of rst_n.
  // verilator lint_off SYNCASYNCNET
`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n)
      start_i |-> index_i <= (COUNT_W + 1)'(parent_i.count) && parent_i.count != '0)
  else $error("hem_node_join: child slot outside the parent");

  assert property (@(posedge clk) disable iff (!rst_n)
      wide_valid_q && !borrow_q |-> 32'(wide_count_q) <= max_entries(CFG, family_i))
  else $error("hem_node_join: merged node of %0d entries over full", wide_count_q);

  assert property (@(posedge clk) disable iff (!rst_n)
      wide_valid_q |-> 32'(left_count) >= min_entries(CFG, family_i)
      && (!borrow_q || 32'(right_count) >= min_entries(CFG, family_i)))
  else $error("hem_node_join: result below the minimum fill");
`endif
  // verilator lint_on SYNCASYNCNET

endmodule
