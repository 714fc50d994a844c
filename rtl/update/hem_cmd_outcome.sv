// Outcome of a command and the writes it makes, from its probe answers and leaf edit.
module hem_cmd_outcome
  import hem_pkg::*;
#(
    parameter hem_cfg_t CFG = HEM_CFG_FULL
) (
    input logic clk,
    input logic rst_n,
    input logic default_i,  // length 0
    input logic overflow_i,  // IPv6 beyond the tree key
    input logic remove_i,
    input logic map_ok_i,  // VRF mapped to the command's partition
    input logic faulted_i,  // VRF marked faulted
    input logic family_i,
    input logic [CODE_W-1:0] len_i,
    input logic [NH_W-1:0] next_hop_i,
    input logic [ADDR_W-1:0] start_i,
    input logic [ADDR_W-1:0] bound_i,
    input logic bound_valid_i,
    input logic plain_i,  // boundary pass: {start_i, 0} is a boundary entry
    input logic pass_i,  // one removal pass of a delete split in two
    input logic root_seen_i,
    input logic tree_root_valid_i,
    input logic [STAGE_W-1:0] tree_root_stage_i,
    input logic default_seen_i,
    input logic default_present_i,  // default route already set
    input logic default_error_i,  // default word uncorrectable in both copies
    input logic [1:0] leaf_seen_i,
    input logic [1:0][PTR_W-1:0] leaf_ptr_i,
    input logic inner_match_i,
    input logic inner_left_i,  // an entry at s left of {s, L}, off the path, may need a rewrite
    input logic walked_i,  // the range walk of a delete has run
    input logic walk_need_i,  // [s, e] reaches beyond the leaf or into an internal node
    input logic bound_inner_i,  // boundary held in an internal node on both paths
    input logic bound_last_i,  // that boundary ends no other route
    input logic bound_adjacent_i,  // lane 0's leaf holds the boundary's predecessor
    input logic [1:0] rsp_seen_i,
    input hem_probe_rsp_t [1:0] rsp_i,
    input logic ovf_seen_i,
    input logic ovf_hit_i,
    input logic [OVF_IDX_W-1:0] ovf_index_i,
    input logic edit_found_i,
    input logic edit_bound_found_i,
    input logic edit_longer_found_i,
    input hem_value_t edit_longer_value_i,
    input hem_value_t edit_longer_under_i,
    input logic edit_bound_addr_found_i,
    input hem_value_t edit_bound_value_i,
    input logic [COUNT_W:0] edit_count_i,
    input hem_entry_t [MAX_ENTRIES+1:0] edit_entries_i,
    input logic [MAX_ENTRIES+1:0] edit_start_slot_i,
    input logic [MAX_ENTRIES+1:0] edit_bound_slot_i,
    input logic tree_full_i,  // the insert would split the top level's root
    output hem_status_e status_o,
    output logic alloc_o,  // needs one word of class_o
    output logic [CLASS_W-1:0] class_o,
    output logic replace_o,  // route present beyond one leaf, so the insert is a walk only
    output logic split_o,  // delete runs as a boundary pass and a start pass
    output logic write_node_o,  // new tree, leaf and root in one wave
    output logic edit_tree_o,  // leaf rewrite, with the splits it needs
    output logic write_root_o,
    output logic root_valid_o,
    output logic write_default_o,
    output logic write_ovf_o,
    output logic free_o,
    output logic [CLASS_W-1:0] free_class_o,
    output logic [PTR_W-1:0] free_ptr_o,
    output logic delta_o,  // VRF route count changes
    output logic [COUNT_W:0] new_count_o,
    output hem_entry_t [MAX_ENTRIES+1:0] new_entries_o
);

  // LIMITS
  localparam int unsigned LEAF_STAGE = CFG.stages - 1;
  localparam logic [CLASS_W-1:0] V4_LEAF_CLASS = CLASS_W'(class_of(FAM_V4, LEAF_STAGE));
  localparam logic [CLASS_W-1:0] V6_LEAF_CLASS = CLASS_W'(class_of(FAM_V6, LEAF_STAGE));

  // NEW ENTRIES
  // The start entry takes the value already at s when a longer route starts
  // there. Its covering route is that route's, or else the predecessor's
  // value. The boundary takes the value in force at e+1 before the command.
  hem_entry_t start_entry;
  hem_entry_t bound_entry;

  always_comb begin
    start_entry.addr = start_i;
    start_entry.code = len_i;
    if (plain_i) begin
      start_entry.value = edit_longer_found_i ? edit_longer_value_i :
          rsp_i[0].cand_valid ? rsp_i[0].cand : '0;
      start_entry.aux = VALUE_W'(1);
    end else if (edit_longer_found_i) begin
      start_entry.value = edit_longer_value_i;
      start_entry.aux   = edit_longer_under_i;
    end else begin
      start_entry.value = '{len: len_i, next_hop: next_hop_i};
      start_entry.aux   = rsp_i[0].cand_valid ? rsp_i[0].cand : '0;
    end

    bound_entry.addr = bound_i;
    bound_entry.code = '0;
    if (edit_bound_addr_found_i) begin
      bound_entry.value = edit_bound_value_i;
    end else begin
      bound_entry.value = rsp_i[1].cand_valid ? rsp_i[1].cand : '0;
    end
    bound_entry.aux = VALUE_W'(1);

    new_count_o = edit_count_i;
    for (int unsigned j = 0; j < MAX_ENTRIES + 2; j++) begin
      if (edit_start_slot_i[j]) begin
        new_entries_o[j] = start_entry;
      end else if (edit_bound_slot_i[j]) begin
        new_entries_o[j] = bound_entry;
      end else begin
        new_entries_o[j] = edit_entries_i[j];
      end
    end
  end

  // DECISION
  logic [CLASS_W-1:0] leaf_class;
  logic               root_is_leaf;
  logic               leaf_shared;

  assign leaf_class   = family_i ? V6_LEAF_CLASS : V4_LEAF_CLASS;
  assign root_is_leaf = 32'(tree_root_stage_i) == LEAF_STAGE;
  assign leaf_shared  = leaf_seen_i[0] && leaf_seen_i[1] && leaf_ptr_i[0] == leaf_ptr_i[1];

  always_comb begin
    status_o        = ST_SUCCESS;
    alloc_o         = 1'b0;
    class_o         = leaf_class;
    replace_o       = 1'b0;
    split_o         = 1'b0;
    write_node_o    = 1'b0;
    edit_tree_o     = 1'b0;
    write_root_o    = 1'b0;
    root_valid_o    = 1'b0;
    write_default_o = 1'b0;
    write_ovf_o     = 1'b0;
    free_o          = 1'b0;
    free_class_o    = leaf_class;
    free_ptr_o      = leaf_ptr_i[0];
    delta_o         = 1'b0;

    if (!map_ok_i) begin
      status_o = ST_BAD_CMD;
    end else if (faulted_i) begin
      status_o = ST_ECC_ERROR;
    end else if (default_i) begin
      // DEFAULT ROUTE
      if (default_error_i) begin
        status_o = ST_ECC_ERROR;
      end else if (!default_seen_i) begin
        status_o = ST_UNSUPPORTED;
      end else if (remove_i && !default_present_i) begin
        status_o = ST_NOT_FOUND;
      end else begin
        write_default_o = 1'b1;
        delta_o         = remove_i || !default_present_i;
      end
    end else if (overflow_i) begin
      // OVERFLOW ENTRY
      if (!ovf_seen_i) begin
        status_o = ST_UNSUPPORTED;
      end else if (ovf_hit_i) begin
        write_ovf_o = 1'b1;
        free_o      = remove_i;
        delta_o     = remove_i;
      end else if (remove_i) begin
        status_o = ST_NOT_FOUND;
      end else begin
        alloc_o     = 1'b1;
        write_ovf_o = 1'b1;
        delta_o     = 1'b1;
      end
      class_o      = CLASS_W'(CLASS_OVF);
      free_class_o = CLASS_W'(CLASS_OVF);
      free_ptr_o   = PTR_W'(ovf_index_i);
    end else begin
      // TREE LEAF
      // A root word bad in both copies is never captured, so the error is
      // judged ahead of the root.
      if (!rsp_seen_i[0] || !rsp_seen_i[1]) begin
        status_o = ST_UNSUPPORTED;
      end else if (rsp_i[0].error || rsp_i[1].error) begin
        status_o = ST_ECC_ERROR;
      end else if (!root_seen_i) begin
        status_o = ST_UNSUPPORTED;
      end else if (!tree_root_valid_i) begin
        if (remove_i) begin
          status_o = ST_NOT_FOUND;
        end else begin
          alloc_o      = 1'b1;
          write_node_o = 1'b1;
          write_root_o = 1'b1;
          root_valid_o = 1'b1;
          delta_o      = 1'b1;
        end
      end else if (!leaf_seen_i[0]) begin
        status_o = ST_UNSUPPORTED;
      end else if (plain_i) begin
        edit_tree_o = 1'b1;
      end else if (!remove_i && (edit_found_i || inner_match_i)) begin
        // A replace inside one leaf is that leaf's rewrite.
        replace_o   = walk_need_i;
        edit_tree_o = !walk_need_i;
      end else if (remove_i && !edit_found_i && !inner_match_i) begin
        status_o = ST_NOT_FOUND;
      end else if (!remove_i && tree_full_i) begin
        status_o = ST_TREE_FULL;
      end else if (!remove_i) begin
        edit_tree_o = 1'b1;
        delta_o     = !edit_found_i;
      end else if (!pass_i && !leaf_shared && !(bound_inner_i && !inner_match_i)) begin
        split_o = 1'b1;
      end else if (bound_valid_i && !edit_bound_found_i && !bound_inner_i) begin
        // A route without its boundary: leave the damaged leaf alone.
        status_o = ST_UNSUPPORTED;
      end else if (!pass_i &&
                   ((inner_match_i && (edit_count_i == '0 || (inner_left_i && walked_i))) ||
                    (bound_inner_i && bound_last_i && (edit_count_i == '0 || !bound_adjacent_i))))
      begin
        // No successor left in the leaf to take the internal entry's place.
        split_o = 1'b1;
      end else if (root_is_leaf && edit_count_i == '0) begin
        write_root_o = 1'b1;
        free_o       = 1'b1;
        delta_o      = 1'b1;
      end else begin
        edit_tree_o = 1'b1;
        delta_o     = 1'b1;
      end
    end
  end

  // The clock and reset serve the assertions only.
  logic unused_clock;
  assign unused_clock = ^{clk, rst_n};

  // ASSERTIONS
  // Lint reads the reset in disable iff as a synchronous use of rst_n.
  // verilator lint_off SYNCASYNCNET
`ifndef SYNTHESIS
  logic any_write;

  assign any_write = write_node_o || edit_tree_o || write_root_o || write_default_o ||
      write_ovf_o || free_o || delta_o || alloc_o;

  assert property (@(posedge clk) disable iff (!rst_n) status_o != ST_SUCCESS |-> !any_write)
  else $error("hem_cmd_outcome: writes decided for a refused command");

  // Node, default and overflow writes share the first operation of the wave.
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {write_node_o, edit_tree_o, write_default_o, write_ovf_o}
  ))
  else $error("hem_cmd_outcome: two writes decided for one wave operation");

  assert property (@(posedge clk) disable iff (!rst_n) alloc_o |-> write_node_o || write_ovf_o)
  else $error("hem_cmd_outcome: word allocated with nothing to write into it");

  assert property (@(posedge clk) disable iff (!rst_n) free_o |-> write_root_o || write_ovf_o)
  else $error("hem_cmd_outcome: word freed without the write that unlinks it");

  assert property (@(posedge clk) disable iff (!rst_n)
      write_root_o && root_valid_o |-> write_node_o && alloc_o)
  else $error("hem_cmd_outcome: new root without a new leaf");

  assert property (@(posedge clk) disable iff (!rst_n) split_o |-> remove_i && !any_write)
  else $error("hem_cmd_outcome: split delete decided with writes of its own");

  assert property (@(posedge clk) disable iff (!rst_n) replace_o |-> !any_write)
  else $error("hem_cmd_outcome: replace decided with writes of its own");

  assert property (@(posedge clk) disable iff (!rst_n) status_o == ST_NOT_FOUND |-> remove_i)
  else $error("hem_cmd_outcome: insert completed as not found");
`endif
  // verilator lint_on SYNCASYNCNET

endmodule
