// Split and merge cascade from the edited leaf up, one level at a time.
module hem_cascade
  import hem_pkg::*;
#(
    parameter hem_cfg_t CFG = HEM_CFG_FULL
) (
    input logic clk,
    input logic rst_n,
    input logic enter_i,  // cascade starts at the leaf
    input logic active_i,  // engine in its build state
    input logic joining_i,  // delete: merges and borrows
    input logic family_i,
    input logic [STAGE_W-1:0] root_stage_i,
    input logic [COUNT_W:0] wide_count_i,  // leaf after its edit
    input hem_entry_t [MAX_ENTRIES+1:0] wide_entries_i,
    input hem_node_t leaf_i,
    input hem_node_t [MAX_STAGES-1:0] path_node_i,  // lane 0's buffer
    input hem_node_t [MAX_STAGES-1:0] sibling_node_i,  // lane 1's buffer
    input logic [MAX_STAGES-1:0][COUNT_W:0] path_index_i,
    input logic [MAX_STAGES-1:0][PTR_W-1:0] left_ptr_i,
    input logic [MAX_STAGES-1:0][PTR_W-1:0] right_ptr_i,
    input logic [MAX_STAGES-1:0] borrow_i,
    input logic [MAX_STAGES-1:0] merge_i,
    input logic leaf_right_i,  // the leaf's sibling is its right neighbour
    output logic start_o,  // first cycle at a level
    output logic insert_o,  // level above the leaf
    output logic [STAGE_W-1:0] stage_o,
    output logic split_o,
    output logic join_o,
    output logic at_root_o,
    output logic [STAGE_W-1:0] parent_stage_o,
    output logic parent_is_root_o,
    output logic split_done_o,
    output logic split_fits_o,
    output hem_node_t split_whole_o,
    output hem_node_t split_left_o,
    output hem_node_t split_right_o,
    output hem_entry_t split_median_o,
    output logic join_nodes_done_o,
    output logic join_parent_done_o,
    output hem_node_t join_first_o,
    output hem_node_t join_second_o,
    output hem_node_t join_parent_o,
    output logic join_carry_o,
    output logic done_o
);

  localparam int unsigned LEAF_STAGE = CFG.stages - 1;

  // SPLIT CASCADE
  // The leaf after its edit is taken whole. Each overfull node leaves its
  // halves in the path buffers (left in lane 0's, right in lane 1's) and
  // sends its median to the parent, up to a node that keeps it or a new root.
  logic                     build_start_q;
  logic                     build_insert_q;
  logic       [STAGE_W-1:0] build_stage_q;
  hem_entry_t               carry_q;
  logic       [  PTR_W-1:0] carry_left_q;
  logic       [  PTR_W-1:0] carry_right_q;
  logic                     split_done;
  logic                     split_fits;
  hem_node_t                split_whole;
  hem_node_t                split_left;
  hem_node_t                split_right;
  hem_entry_t               split_median;
  logic                     build_at_root;
  logic                     build_split;

  assign build_at_root = build_stage_q == root_stage_i;
  assign build_split   = active_i && !joining_i;

  hem_node_split #(
      .CFG(CFG)
  ) u_node_split (
      .clk           (clk),
      .rst_n         (rst_n),
      .start_i       (build_start_q && !joining_i),
      .family_i      (family_i),
      .insert_i      (build_insert_q),
      .wide_count_i  (wide_count_i),
      .wide_entries_i(wide_entries_i),
      .node_i        (path_node_i[build_stage_q]),
      .index_i       (path_index_i[build_stage_q]),
      .carry_i       (carry_q),
      .left_ptr_i    (carry_left_q),
      .right_ptr_i   (carry_right_q),
      .done_o        (split_done),
      .fits_o        (split_fits),
      .whole_o       (split_whole),
      .left_o        (split_left),
      .right_o       (split_right),
      .median_o      (split_median)
  );

  always_ff @(posedge clk) begin
    if (build_split && split_done && !split_fits) begin
      carry_q       <= split_median;
      carry_left_q  <= left_ptr_i[build_stage_q];
      carry_right_q <= right_ptr_i[build_stage_q];
    end
  end

  // MERGE CASCADE
  // The underfull node is rebuilt with its sibling, the merged node or the
  // left half in lane 0's buffer and the right half in lane 1's. The parent
  // is rewritten in place, or carried up when it underflows in turn.
  logic                    build_join;
  logic                    join_nodes_done;
  logic                    join_parent_done;
  hem_node_t               join_node;
  hem_node_t               join_first;
  hem_node_t               join_second;
  hem_node_t               join_parent;
  hem_node_t               carry_node_q;
  logic      [STAGE_W-1:0] parent_stage;
  logic                    parent_is_root;
  logic                    join_carry;

  assign build_join = active_i && joining_i;
  assign parent_stage = build_stage_q - 1'b1;
  assign parent_is_root = parent_stage == root_stage_i;
  assign join_node = 32'(build_stage_q) == LEAF_STAGE ? leaf_i : carry_node_q;

  // The join takes the sibling on the left unless the node is the first
  // child. A leaf whose right sibling came with the probe is joined as that
  // sibling's left neighbour instead, which gives the same nodes and parent.
  logic                 join_swap;
  hem_node_t            join_own;
  hem_node_t            join_other;
  logic     [COUNT_W:0] join_index;

  assign join_swap  = leaf_right_i && 32'(build_stage_q) == LEAF_STAGE;
  assign join_own   = join_swap ? sibling_node_i[build_stage_q] : join_node;
  assign join_other = join_swap ? join_node : sibling_node_i[build_stage_q];
  assign join_index = join_swap ? path_index_i[parent_stage] + 1'b1 : path_index_i[parent_stage];
  assign join_carry     = merge_i[build_stage_q] && !parent_is_root &&
      32'(join_parent.count) < min_entries(
      CFG, family_i
  );

  hem_node_join #(
      .CFG(CFG)
  ) u_node_join (
      .clk          (clk),
      .rst_n        (rst_n),
      .start_i      (build_start_q && joining_i),
      .family_i     (family_i),
      .borrow_i     (borrow_i[build_stage_q]),
      .node_i       (join_own),
      .sibling_i    (join_other),
      .parent_i     (path_node_i[parent_stage]),
      .index_i      (join_index),
      .first_ptr_i  (left_ptr_i[build_stage_q]),
      .second_ptr_i (right_ptr_i[build_stage_q]),
      .nodes_done_o (join_nodes_done),
      .first_o      (join_first),
      .second_o     (join_second),
      .parent_done_o(join_parent_done),
      .parent_o     (join_parent)
  );

  always_ff @(posedge clk) begin
    if (build_join && join_parent_done && join_carry) begin
      carry_node_q <= join_parent;
    end
  end

  // BUILD CONTROL
  logic build_done;
  logic build_next;

  assign build_done = (build_split && split_done && (split_fits || build_at_root)) ||
      (build_join && join_parent_done && !join_carry);
  assign build_next = (build_split && split_done && !split_fits && !build_at_root) ||
      (build_join && join_parent_done && join_carry);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      build_start_q  <= 1'b0;
      build_insert_q <= 1'b0;
      build_stage_q  <= '0;
    end else if (enter_i) begin
      build_start_q  <= 1'b1;
      build_insert_q <= 1'b0;
      build_stage_q  <= STAGE_W'(LEAF_STAGE);
    end else if (build_next) begin
      build_start_q  <= 1'b1;
      build_insert_q <= 1'b1;
      build_stage_q  <= build_stage_q - 1'b1;
    end else begin
      build_start_q <= 1'b0;
    end
  end


  assign start_o            = build_start_q;
  assign insert_o           = build_insert_q;
  assign stage_o            = build_stage_q;
  assign split_o            = build_split;
  assign join_o             = build_join;
  assign at_root_o          = build_at_root;
  assign parent_stage_o     = parent_stage;
  assign parent_is_root_o   = parent_is_root;
  assign split_done_o       = split_done;
  assign split_fits_o       = split_fits;
  assign split_whole_o      = split_whole;
  assign split_left_o       = split_left;
  assign split_right_o      = split_right;
  assign split_median_o     = split_median;
  assign join_nodes_done_o  = join_nodes_done;
  assign join_parent_done_o = join_parent_done;
  assign join_first_o       = join_first;
  assign join_second_o      = join_second;
  assign join_parent_o      = join_parent;
  assign join_carry_o       = join_carry;
  assign done_o             = build_done;

  // ASSERTIONS
  // Lint reads the reset in disable iff as a synchronous use of rst_n.
  // verilator lint_off SYNCASYNCNET
`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) !(build_split && build_join))
  else $error("hem_cascade: split and merge cascade at once");

  assert property (@(posedge clk) disable iff (!rst_n)
      (split_o || join_o) && start_o |-> stage_o >= root_stage_i)
  else $error("hem_cascade: cascade above the root at stage %0d", stage_o);
`endif
  // verilator lint_on SYNCASYNCNET

endmodule
