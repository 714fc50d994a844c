// Decision of the tree engine: where a pass goes next, and its status, node and free registers.
module hem_decision
  import hem_pkg::*;
#(
    parameter type adm_rsp_t = hem_adm_rsp_t
) (
    input logic clk,
    input logic rst_n,
    input logic idle_i,  // engine in its idle state
    input logic prep_i,  // engine in its prep state
    input logic decide_i,  // engine in its decide state
    input logic judge_i,  // engine in its judge state
    input logic fetched_i,  // every sibling the repair needs came with the probe
    input logic read_error_i,  // a sibling read bad in both copies
    input logic admit_i,  // engine in its admit state
    input logic walk_i,  // engine in its walk state
    input logic cpl_i,  // engine in its completion state
    input logic bad_i,
    input logic tree_i,
    input logic remove_i,
    input logic [PART_W-1:0] part_i,
    input logic key_bound_valid_i,
    input logic leaf_shared_i,
    input logic bound_inner_i,
    input logic bound_pass_i,
    input logic bound_done_i,
    input logic adm_held_i,
    input logic walk_first_i,  // decision starts a walk
    input logic written_i,
    // outcome
    input hem_status_e decide_status_i,
    input logic decide_split_i,
    input logic decide_alloc_i,
    input logic [CLASS_W-1:0] decide_class_i,
    input logic decide_node_i,
    input logic decide_edit_i,
    input logic decide_root_i,
    input logic decide_root_valid_i,
    input logic decide_default_i,
    input logic decide_ovf_i,
    input logic [CLASS_W-1:0] decide_free_class_i,
    input logic [PTR_W-1:0] decide_free_ptr_i,
    input logic decide_delta_i,
    input hem_node_t new_leaf_i,
    // plans
    input logic plan_alloc_i,
    input logic [MAX_STAGES-1:0] plan_split_i,
    input logic plan_root_split_i,
    input logic [NUM_CLASSES-1:0][2:0] plan_count_i,
    input logic [NUM_CLASSES-1:0][2:0] plan_shadow_i,
    input logic [MAX_STAGES-1:0] merge_read_i,
    input logic [MAX_STAGES-1:0] merge_borrow_i,
    input logic [MAX_STAGES-1:0] merge_merge_i,
    input logic merge_shrink_i,
    input logic [NUM_CLASSES-1:0][2:0] merge_count_i,
    // overflow slot, admission, walk and completion
    input logic [OVF_IDX_W-1:0] ovf_index_i,  // probe's answer
    input logic pop_one_done_i,
    input logic [OVF_IDX_W-1:0] pop_index_i,  // popped overflow slot
    input logic adm_done_i,
    input adm_rsp_t adm_rsp_i,
    input logic walk_done_i,
    input logic walk_error_i,
    input logic cpl_ready_i,
    // where the pass goes next
    output logic two_leaf_o,  // first probe of a two-leaf insert
    output logic split_start_o,  // passes of a split delete start
    output logic needs_words_o,
    output logic read_next_o,  // on to sibling reads
    // registers
    output hem_status_e status_o,
    output logic [CLASS_W-1:0] alloc_class_o,
    output logic alloc_one_o,
    output logic write_node_o,
    output logic edit_tree_o,
    output logic write_root_o,
    output logic write_root_valid_o,
    output logic write_default_o,
    output logic write_ovf_o,
    output hem_node_t node_o,  // new leaf
    output logic [OVF_IDX_W-1:0] ovf_write_index_o,
    output hem_free_t free_one_o,
    output logic delta_o,
    output logic cpl_taken_o,
    output logic [MAX_STAGES-1:0] split_o,  // insert: nodes that split
    output logic root_split_o,
    output logic [MAX_STAGES-1:0] borrow_o,  // delete: levels that borrow
    output logic [MAX_STAGES-1:0] merge_o,  // delete: levels that merge
    output logic shrink_o,
    output logic joining_o,  // delete leaves its leaf underfull
    output logic [NUM_CLASSES-1:0][2:0] count_o,
    output logic [NUM_CLASSES-1:0][2:0] shadow_o
);

  // NEXT STEP
  logic                        two_leaf;
  logic                        split_start;
  logic                        needs_words;
  logic                        read_next;
  logic [NUM_CLASSES-1:0][2:0] total_count_q;  // words of both passes
  logic [NUM_CLASSES-1:0][2:0] total_shadow_q;

  assign two_leaf = decide_status_i == ST_SUCCESS && tree_i && !remove_i && decide_edit_i &&
      key_bound_valid_i && !leaf_shared_i && !bound_inner_i && !bound_pass_i && !bound_done_i;
  assign needs_words = decide_alloc_i ||
      (decide_edit_i && !remove_i && (bound_pass_i ? total_count_q != '0 : plan_alloc_i));
  assign split_start = decide_status_i == ST_SUCCESS && decide_split_i && !walk_first_i;

  assign two_leaf_o = two_leaf;
  assign split_start_o = split_start;
  assign needs_words_o = needs_words;
  assign read_next   = decide_status_i == ST_SUCCESS && !two_leaf && !split_start &&
      !walk_first_i && !adm_held_i && !needs_words && decide_edit_i && remove_i &&
      merge_read_i != '0;
  assign read_next_o = read_next;

  always_ff @(posedge clk) begin
    if (decide_i && two_leaf) begin
      total_count_q  <= plan_count_i;
      total_shadow_q <= plan_shadow_i;
    end
  end

  // STATUS AND WRITES
  hem_status_e                        status_q;
  logic        [    CLASS_W-1:0]      alloc_class_q;
  logic                               alloc_one_q;
  logic                               write_node_q;
  logic                               edit_tree_q;
  logic                               write_root_q;
  logic                               root_valid_q;
  logic                               write_default_q;
  logic                               write_ovf_q;
  hem_node_t                          node_q;
  logic        [  OVF_IDX_W-1:0]      ovf_index_q;
  hem_free_t                          free_one_q;
  logic                               delta_q;
  logic                               cpl_taken_q;
  logic        [ MAX_STAGES-1:0]      split_q;
  logic                               root_split_q;
  logic        [ MAX_STAGES-1:0]      borrow_q;
  logic        [ MAX_STAGES-1:0]      merge_q;
  logic                               shrink_q;
  logic                               joining_q;
  logic        [NUM_CLASSES-1:0][2:0] count_q;
  logic        [NUM_CLASSES-1:0][2:0] shadow_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_q        <= ST_SUCCESS;
      alloc_one_q     <= 1'b0;
      write_node_q    <= 1'b0;
      edit_tree_q     <= 1'b0;
      write_root_q    <= 1'b0;
      root_valid_q    <= 1'b0;
      write_default_q <= 1'b0;
      write_ovf_q     <= 1'b0;
      delta_q         <= 1'b0;
      cpl_taken_q     <= 1'b0;
      alloc_class_q   <= '0;
      split_q         <= '0;
      root_split_q    <= 1'b0;
      borrow_q        <= '0;
      merge_q         <= '0;
      shrink_q        <= 1'b0;
      joining_q       <= 1'b0;
    end else if (idle_i) begin
      alloc_one_q     <= 1'b0;
      write_node_q    <= 1'b0;
      edit_tree_q     <= 1'b0;
      write_root_q    <= 1'b0;
      write_default_q <= 1'b0;
      write_ovf_q     <= 1'b0;
      delta_q         <= 1'b0;
      cpl_taken_q     <= 1'b0;
      split_q         <= '0;
      root_split_q    <= 1'b0;
      borrow_q        <= '0;
      merge_q         <= '0;
      shrink_q        <= 1'b0;
      joining_q       <= 1'b0;
    end else if (prep_i) begin
      if (bad_i) begin
        status_q <= ST_BAD_CMD;
      end
    end else if (decide_i) begin
      // A refusal after the walk of a delete has written is partly applied.
      status_q <= written_i && decide_status_i != ST_SUCCESS ? ST_PARTIAL : decide_status_i;
      alloc_class_q <= decide_class_i;
      alloc_one_q <= decide_alloc_i;
      write_node_q <= decide_node_i;
      edit_tree_q <= decide_edit_i;
      write_root_q <= decide_root_i;
      root_valid_q <= decide_root_valid_i;
      write_default_q <= decide_default_i;
      write_ovf_q <= decide_ovf_i;
      // A split delete counts its route in the start pass, ahead of
      // its boundary pass.
      delta_q <= (delta_q && bound_pass_i && remove_i) ||
          (decide_delta_i && !walk_first_i && !two_leaf && !bound_pass_i);
      split_q <= decide_edit_i && !remove_i ? plan_split_i : '0;
      root_split_q <= decide_edit_i && !remove_i && plan_root_split_i;
      joining_q <= decide_edit_i && remove_i && merge_read_i != '0;
      // With its siblings at hand the repair is judged here and the engine
      // goes straight on to admission.
      if (read_next && fetched_i) begin
        borrow_q <= merge_borrow_i;
        merge_q  <= merge_merge_i;
        shrink_q <= merge_shrink_i;
      end
    end else if (judge_i) begin
      borrow_q <= merge_borrow_i;
      merge_q  <= merge_merge_i;
      shrink_q <= merge_shrink_i;
      // A split delete whose start pass has written keeps its count.
      if (read_error_i) begin
        status_q     <= written_i ? ST_PARTIAL : ST_ECC_ERROR;
        write_node_q <= 1'b0;
        edit_tree_q  <= 1'b0;
        write_root_q <= 1'b0;
        write_ovf_q  <= 1'b0;
        delta_q      <= delta_q && bound_pass_i && remove_i;
      end
    end else if (admit_i) begin
      if (adm_done_i && !adm_rsp_i.ok) begin
        if (written_i) begin
          status_q <= ST_PARTIAL;
        end else if (alloc_class_q == CLASS_W'(CLASS_OVF) && !edit_tree_q &&
                     adm_rsp_i.status == ST_NO_SPACE) begin
          status_q <= ST_OVF_FULL;
        end else begin
          status_q <= adm_rsp_i.status;
        end
        write_node_q <= 1'b0;
        edit_tree_q  <= 1'b0;
        write_root_q <= 1'b0;
        write_ovf_q  <= 1'b0;
        delta_q      <= delta_q && bound_pass_i && remove_i;
      end
    end else if (walk_i) begin
      if (walk_done_i && walk_error_i) begin
        status_q <= written_i ? ST_PARTIAL : ST_ECC_ERROR;
      end else if (walk_done_i) begin
        status_q <= ST_SUCCESS;
      end
    end else if (cpl_i) begin
      if (cpl_ready_i) begin
        cpl_taken_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (decide_i) begin
      node_q     <= new_leaf_i;
      free_one_q <= '{partition: part_i, class_id: decide_free_class_i, ptr: decide_free_ptr_i};
      count_q    <= bound_pass_i ? total_count_q : plan_count_i;
      shadow_q   <= bound_pass_i ? total_shadow_q : plan_shadow_i;
    end
    if (judge_i || (decide_i && read_next && fetched_i)) begin
      count_q  <= merge_count_i;
      shadow_q <= merge_count_i;
    end
  end

  always_ff @(posedge clk) begin
    if (decide_i) begin
      ovf_index_q <= ovf_index_i;
    end else if (pop_one_done_i) begin
      ovf_index_q <= pop_index_i;
    end
  end

  assign status_o           = status_q;
  assign alloc_class_o      = alloc_class_q;
  assign alloc_one_o        = alloc_one_q;
  assign write_node_o       = write_node_q;
  assign edit_tree_o        = edit_tree_q;
  assign write_root_o       = write_root_q;
  assign write_root_valid_o = root_valid_q;
  assign write_default_o    = write_default_q;
  assign write_ovf_o        = write_ovf_q;
  assign node_o             = node_q;
  assign ovf_write_index_o  = ovf_index_q;
  assign free_one_o         = free_one_q;
  assign delta_o            = delta_q;
  assign cpl_taken_o        = cpl_taken_q;
  assign split_o            = split_q;
  assign root_split_o       = root_split_q;
  assign borrow_o           = borrow_q;
  assign merge_o            = merge_q;
  assign shrink_o           = shrink_q;
  assign joining_o          = joining_q;
  assign count_o            = count_q;
  assign shadow_o           = shadow_q;

  // ASSERTIONS
  // Lint reads the reset in disable iff as a synchronous use of rst_n.
  // verilator lint_off SYNCASYNCNET
`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n)
      !(prep_i || decide_i || judge_i || admit_i || walk_i) |=> status_q == $past(
      status_q
  ))
  else $error("hem_decision: status changed outside its states");

  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      write_node_q
  ) || $rose(
      edit_tree_q
  ) || $rose(
      write_root_q
  ) || $rose(
      write_ovf_q
  ) || $rose(
      write_default_q
  ) |-> $past(
      decide_i
  ))
  else $error("hem_decision: write set outside the decision");

  assert property (@(posedge clk) disable iff (!rst_n) two_leaf |-> !split_start)
  else $error("hem_decision: two-leaf insert and split delete at once");
`endif
  // verilator lint_on SYNCASYNCNET

endmodule
