// Tree writes still owed by a command, and the words it frees once its last wave is taken.
module hem_write_set
  import hem_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic idle_i,  // engine in its idle state
    input logic decide_i,  // engine in its decide state
    input logic write_enter_i,  // writes start without a cascade
    input logic write_i,  // engine in its write state
    input logic free_i,  // engine in its free state
    input logic wave_accept_i,
    input logic edit_tree_i,
    input logic [PART_W-1:0] part_i,
    input logic family_i,
    input hem_node_t [MAX_STAGES-1:0] path_node_i,  // lane 0's buffer
    input logic [1:0][MAX_STAGES-1:0][PTR_W-1:0] path_ptr_i,
    input logic [MAX_STAGES-1:0][PTR_W-1:0] read_ptr_i,
    input logic decide_edit_i,
    input hem_status_e decide_status_i,
    input logic decide_free_i,
    input hem_free_t free_one_i,
    input logic inner_delete_i,
    input logic [STAGE_W-1:0] inner_stage_i,
    input logic bound_inner_i,
    input logic bound_shared_i,
    input logic [STAGE_W-1:0] bound_stage_i,
    input hem_node_t inner_node_i,
    input logic build_split_i,
    input logic build_join_i,
    input logic build_at_root_i,
    input logic [STAGE_W-1:0] build_stage_i,
    input logic [STAGE_W-1:0] parent_stage_i,
    input logic parent_is_root_i,
    input logic split_done_i,
    input logic split_fits_i,
    input hem_entry_t split_median_i,
    input logic join_nodes_done_i,
    input logic join_parent_done_i,
    input logic join_carry_i,
    input logic [MAX_STAGES-1:0] borrow_i,
    input logic [MAX_STAGES-1:0] merge_i,
    input logic shrink_i,
    input logic [MAX_STAGES-1:0][PTR_W-1:0] left_ptr_i,
    input logic [MAX_STAGES-1:0][PTR_W-1:0] right_ptr_i,
    input logic [PTR_W-1:0] new_root_ptr_i,
    input logic [STAGE_W-1:0] new_root_stage_i,
    input logic [MAX_STAGES-1:0] left_pick_i,  // picks of the offered wave
    input logic [MAX_STAGES-1:0] right_pick_i,
    input logic new_root_pick_i,
    input logic link_pick_i,
    input logic inner_pick_i,
    output logic simple_pending_o,
    output logic [MAX_STAGES-1:0] left_pending_o,
    output logic [MAX_STAGES-1:0] right_pending_o,
    output logic new_root_pending_o,
    output logic link_pending_o,
    output logic link_root_o,
    output logic [STAGE_W-1:0] top_stage_o,
    output logic [STAGE_W-1:0] root_link_stage_o,
    output logic [PTR_W-1:0] root_link_ptr_o,
    output hem_node_t new_root_o,
    output logic inner_pending_o,
    output logic inner_far_o,
    output logic [STAGE_W-1:0] inner_stage_o,
    output hem_node_t inner_write_node_o,
    output logic [PTR_W-1:0] inner_write_ptr_o,
    output logic [MAX_STAGES-1:0] free_split_o,
    output logic free_pending_o,  // words still to hand over
    output logic free_valid_o,
    input logic free_ready_i,
    output hem_free_t free_o
);

  // DEFERRED FREE
  // Replaced words are handed over one per cycle from the cycle in which the
  // last write wave is taken, which is the wave that unlinks them. The engine
  // holds a word until the allocator takes it.
  logic      [MAX_STAGES-1:0] free_split_q;  // old words of the rebuilt path nodes
  logic      [MAX_STAGES-1:0] free_sibling_q;  // old words of the rebuilt siblings
  logic                       free_one_pending_q;
  logic      [MAX_STAGES-1:0] free_pick;
  logic      [MAX_STAGES-1:0] free_sibling_pick;
  hem_free_t                  free_split;

  always_comb begin
    logic found;
    free_pick         = '0;
    free_split        = '{partition: part_i, class_id: '0, ptr: '0};
    found             = 1'b0;
    free_sibling_pick = '0;
    for (int stage = MAX_STAGES - 1; stage >= 0; stage--) begin
      if (!found && free_split_q[stage]) begin
        free_pick[stage]    = 1'b1;
        free_split.class_id = CLASS_W'(class_of(family_i, unsigned'(stage)));
        free_split.ptr      = path_ptr_i[0][stage];
        found               = 1'b1;
      end
    end
    for (int stage = MAX_STAGES - 1; stage >= 0; stage--) begin
      if (!found && free_sibling_q[stage]) begin
        free_sibling_pick[stage] = 1'b1;
        free_split.class_id      = CLASS_W'(class_of(family_i, unsigned'(stage)));
        free_split.ptr           = read_ptr_i[stage];
        found                    = 1'b1;
      end
    end
  end

  assign free_pending_o = free_one_pending_q || free_split_q != '0 || free_sibling_q != '0;
  assign free_valid_o = free_i && free_pending_o;
  assign free_o = free_one_pending_q ? free_one_i : free_split;
  assign free_split_o = free_split_q;

  // WRITE SET
  logic                       simple_pending_q;
  logic      [MAX_STAGES-1:0] left_pending_q;
  logic      [MAX_STAGES-1:0] right_pending_q;
  logic                       new_root_pending_q;
  logic                       link_pending_q;
  logic                       link_root_q;
  logic      [   STAGE_W-1:0] top_stage_q;
  logic      [   STAGE_W-1:0] root_link_stage_q;  // root table entry of the link
  logic      [     PTR_W-1:0] root_link_ptr_q;
  hem_node_t                  new_root_q;
  logic                       tree_accept;
  logic                       inner_q;  // internal entry rewritten with the link
  logic      [   STAGE_W-1:0] inner_stage_q;
  logic                       inner_done_q;
  logic                       inner_far_q;  // boundary's node off lane 0's path
  hem_node_t                  inner_far_node_q;
  logic      [     PTR_W-1:0] inner_far_ptr_q;

  // The rewritten node goes in the linking wave unless the cascade rebuilt
  // it, or rewrote it as the link itself. A node off lane 0's path is never
  // rebuilt by the cascade, so it is always written, in a wave of its own.
  assign inner_pending_o = inner_q && !inner_done_q && link_pending_q &&
      (inner_far_q || (!link_root_q && top_stage_q > inner_stage_q));
  assign inner_write_node_o = inner_far_q ? inner_far_node_q : path_node_i[inner_stage_q];
  assign inner_write_ptr_o = inner_far_q ? inner_far_ptr_q : path_ptr_i[0][inner_stage_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inner_q      <= 1'b0;
      inner_done_q <= 1'b0;
    end else if (decide_i) begin
      inner_q      <= decide_edit_i && (inner_delete_i || bound_inner_i) && decide_status_i == ST_SUCCESS;
      inner_done_q <= 1'b0;
    end else if (tree_accept && inner_pick_i) begin
      inner_done_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inner_far_q <= 1'b0;
    end else if (decide_i) begin
      inner_far_q <= !inner_delete_i && bound_inner_i && !bound_shared_i;
    end
  end

  always_ff @(posedge clk) begin
    if (decide_i) begin
      inner_stage_q    <= inner_delete_i ? inner_stage_i : bound_stage_i;
      inner_far_node_q <= inner_node_i;
      inner_far_ptr_q  <= path_ptr_i[1][bound_stage_i];
    end
  end

  assign tree_accept = wave_accept_i && write_i && edit_tree_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      simple_pending_q   <= 1'b0;
      left_pending_q     <= '0;
      right_pending_q    <= '0;
      new_root_pending_q <= 1'b0;
      link_pending_q     <= 1'b0;
      link_root_q        <= 1'b0;
      top_stage_q        <= '0;
      root_link_stage_q  <= '0;
      free_split_q       <= '0;
      free_sibling_q     <= '0;
      free_one_pending_q <= 1'b0;
    end else if (idle_i) begin
      simple_pending_q   <= 1'b0;
      left_pending_q     <= '0;
      right_pending_q    <= '0;
      new_root_pending_q <= 1'b0;
      link_pending_q     <= 1'b0;
      link_root_q        <= 1'b0;
      free_split_q       <= '0;
      free_sibling_q     <= '0;
      free_one_pending_q <= 1'b0;
    end else begin
      if (write_enter_i) begin
        simple_pending_q <= 1'b1;
      end else if (wave_accept_i && write_i && !edit_tree_i) begin
        simple_pending_q <= 1'b0;
      end

      if (decide_i) begin
        free_one_pending_q <= decide_free_i && decide_status_i == ST_SUCCESS;
      end else if (free_valid_o && free_ready_i && free_one_pending_q) begin
        free_one_pending_q <= 1'b0;
      end

      if (build_join_i && join_nodes_done_i) begin
        left_pending_q[build_stage_i]  <= 1'b1;
        right_pending_q[build_stage_i] <= borrow_i[build_stage_i];
        free_split_q[build_stage_i]    <= 1'b1;
        free_sibling_q[build_stage_i]  <= 1'b1;
      end else if (build_join_i && join_parent_done_i && !join_carry_i) begin
        link_pending_q <= 1'b1;
        if (merge_i[build_stage_i] && parent_is_root_i && shrink_i) begin
          link_root_q                  <= 1'b1;
          root_link_stage_q            <= build_stage_i;
          free_split_q[parent_stage_i] <= 1'b1;
        end else begin
          link_root_q <= 1'b0;
          top_stage_q <= parent_stage_i;
        end
      end else if (build_split_i && split_done_i) begin
        if (split_fits_i) begin
          link_pending_q <= 1'b1;
          link_root_q    <= 1'b0;
          top_stage_q    <= build_stage_i;
        end else begin
          left_pending_q[build_stage_i]  <= 1'b1;
          right_pending_q[build_stage_i] <= 1'b1;
          free_split_q[build_stage_i]    <= 1'b1;
          if (build_at_root_i) begin
            new_root_pending_q <= 1'b1;
            link_pending_q     <= 1'b1;
            link_root_q        <= 1'b1;
            root_link_stage_q  <= new_root_stage_i;
          end
        end
      end else if (tree_accept) begin
        left_pending_q     <= left_pending_q & ~left_pick_i;
        right_pending_q    <= right_pending_q & ~right_pick_i;
        new_root_pending_q <= new_root_pending_q && !new_root_pick_i;
        link_pending_q     <= link_pending_q && !link_pick_i;
      end

      // The first word can go in the cycle of the last take.
      if (free_valid_o && free_ready_i && !free_one_pending_q) begin
        free_split_q   <= free_split_q & ~free_pick;
        free_sibling_q <= free_sibling_q & ~free_sibling_pick;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (build_join_i && join_parent_done_i && !join_carry_i) begin
      root_link_ptr_q <= left_ptr_i[build_stage_i];
    end else if (build_split_i && split_done_i && !split_fits_i && build_at_root_i) begin
      root_link_ptr_q <= new_root_ptr_i;
    end
  end

  always_ff @(posedge clk) begin
    if (build_split_i && split_done_i && !split_fits_i && build_at_root_i) begin
      new_root_q             <= '0;
      new_root_q.count       <= COUNT_W'(1);
      new_root_q.entries[0]  <= split_median_i;
      new_root_q.children[0] <= left_ptr_i[build_stage_i];
      new_root_q.children[1] <= right_ptr_i[build_stage_i];
    end
  end

  assign simple_pending_o   = simple_pending_q;
  assign left_pending_o     = left_pending_q;
  assign right_pending_o    = right_pending_q;
  assign new_root_pending_o = new_root_pending_q;
  assign link_pending_o     = link_pending_q;
  assign link_root_o        = link_root_q;
  assign top_stage_o        = top_stage_q;
  assign root_link_stage_o  = root_link_stage_q;
  assign root_link_ptr_o    = root_link_ptr_q;
  assign new_root_o         = new_root_q;
  assign inner_far_o        = inner_far_q;
  assign inner_stage_o      = inner_stage_q;

  // ASSERTIONS
  // Lint reads the reset in disable iff as a synchronous use of rst_n.
  // verilator lint_off SYNCASYNCNET
`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n)
      free_valid_o && !free_ready_i |=> free_valid_o && $stable(
      free_o
  ))
  else $error("hem_write_set: free dropped or changed before it was taken");
`endif
  // verilator lint_on SYNCASYNCNET

endmodule
