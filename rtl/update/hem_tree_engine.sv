// Tree update engine: probes, admission, node edits, splits and completions.
module hem_tree_engine
  import hem_pkg::*;
#(
    parameter hem_cfg_t CFG = HEM_CFG_FULL,
    localparam int unsigned SLOT_W = $clog2(CFG.frame_len)
) (
    input  logic                                                    clk,
    input  logic                                                    rst_n,
    input  logic               [   SLOT_W-1:0]                      slot_i,
    input  logic                                                    grant_valid_i,
    output logic                                                    grant_ready_o,
    input  hem_grant_t                                              grant_i,
    output logic                                                    step_valid_o,
    output hem_step_t                                               step_o,
    output logic                                                    cpl_valid_o,
    input  logic                                                    cpl_ready_i,
    output hem_cpl_req_t                                            cpl_o,
    output hem_map_req_t                                            part_query_o,
    input  hem_map_rsp_t                                            part_answer_i,
    output hem_route_delta_t                                        route_delta_o,
    output hem_vrf_use_t                                            engine_vrf_o,
    output logic                                                    adm_valid_o,
    output hem_adm_req_t                                            adm_o,
    input  logic                                                    adm_done_i,
    input  hem_adm_rsp_t                                            adm_rsp_i,
    output logic                                                    adm_release_o,
    output logic                                                    pop_valid_o,
    output logic               [  CLASS_W-1:0]                      pop_class_o,
    input  logic                                                    pop_done_i,
    input  logic               [    PTR_W-1:0]                      pop_ptr_i,
    output logic                                                    free_valid_o,
    input  logic                                                    free_ready_i,
    output hem_free_t                                               free_o,
    output logic                                                    wave_valid_o,
    output logic                                                    wave_soon_o,
    input  logic                                                    wave_ready_i,
    output hem_wave_t                                               wave_o,
    input  logic               [WAVE_ID_W-1:0]                      wave_id_i,
    input  logic                                                    wave_done_i,
    input  logic               [WAVE_ID_W-1:0]                      wave_done_id_i,
    input  hem_tap_root_t      [          1:0]                      tap_root_i,
    input  hem_tap_default_t   [          1:0]                      tap_default_i,
    input  hem_tap_node_t      [          1:0][1:0][MAX_STAGES-1:0] tap_node_i,
    input  hem_probe_rsp_t     [          1:0]                      probe_rsp_i,
    input  hem_ovf_probe_rsp_t                                      ovf_probe_rsp_i,
    output logic                                                    walk_valid_o,
    input  logic                                                    walk_ready_i,
    output hem_walk_req_t                                           walk_o,
    input  logic                                                    walk_done_i,
    input  hem_walk_rsp_t                                           walk_rsp_i,
    output hem_vrf_use_t                                            fault_o,
    output hem_ecc_event_t     [          1:0]                      ecc_event_o
);

  localparam int unsigned LEAF_STAGE = CFG.stages - 1;
  localparam int unsigned MAX_WAVES = 3;  // waves of the engine in flight
  localparam int unsigned FLIGHT_W = 2;

  typedef enum logic [4:0] {
    S_IDLE       = 5'd0,
    S_SETUP      = 5'd1,
    S_PREP       = 5'd2,
    S_PROBE      = 5'd3,
    S_PROBE_WAIT = 5'd4,
    S_PLAN       = 5'd5,
    S_DECIDE     = 5'd6,
    S_READ       = 5'd7,
    S_READ_WAIT  = 5'd8,
    S_JUDGE      = 5'd9,
    S_ADMIT      = 5'd10,
    S_POP        = 5'd11,
    S_BUILD      = 5'd12,
    S_WRITE      = 5'd13,
    S_FREE       = 5'd15,
    S_CPL        = 5'd16,
    S_STEP       = 5'd17,
    S_WALK       = 5'd18
  } state_e;

  state_e state_q;
  state_e state_next;
  state_e state_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_last_q <= S_IDLE;
    end else begin
      state_last_q <= state_q;
    end
  end

  // FRAME SLOT
  // The slot that the step and walk counts compare is taken from a register
  // of the slot before it, which the frame counter steps by one, so that no
  // path runs from slot_i to the step and walk ports. It resets to 0 with
  // the counter.
  logic [SLOT_W-1:0] slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_q <= '0;
    end else if (slot_i == SLOT_W'(CFG.frame_len - 1)) begin
      slot_q <= '0;
    end else begin
      slot_q <= slot_i + 1'b1;
    end
  end

  // COMMAND, CHECKS AND PARTITION QUERY
  logic [  PART_W-1:0] part;
  logic [   VRF_W-1:0] cmd_vrf;
  logic                family;
  logic [    NH_W-1:0] next_hop;
  logic [COOKIE_W-1:0] cookie;
  logic [   LEN_W-1:0] cmd_len;
  logic                remove;
  logic [  CODE_W-1:0] tree_len;
  logic                cmd_bad;
  logic                cmd_default;
  logic                cmd_overflow;
  logic                tree_cmd;
  logic [  ADDR_W-1:0] range_start;
  logic [  ADDR_W-1:0] range_bound;
  logic [  ADDR_W-1:0] range_end;
  logic                range_bound_valid;
  logic [   KEY_W-1:0] ovf_prefix;
  logic                map_done;
  logic                map_ok;
  logic                map_faulted;

  hem_cmd_check #(
      .CFG      (CFG),
      .map_req_t(hem_map_req_t),
      .map_rsp_t(hem_map_rsp_t)
  ) u_cmd_check (
      .clk          (clk),
      .rst_n        (rst_n),
      .grant_i      (grant_valid_i && grant_ready_o),
      .grant_cmd_i  (grant_i),
      .setup_i      (state_q == S_SETUP),
      .prep_i       (state_q == S_PREP),
      .part_query_o (part_query_o),
      .part_answer_i(part_answer_i),
      .part_o       (part),
      .vrf_o        (cmd_vrf),
      .family_o     (family),
      .next_hop_o   (next_hop),
      .cookie_o     (cookie),
      .len_o        (cmd_len),
      .remove_o     (remove),
      .tree_len_o   (tree_len),
      .bad_o        (cmd_bad),
      .default_o    (cmd_default),
      .overflow_o   (cmd_overflow),
      .tree_o       (tree_cmd),
      .start_o      (range_start),
      .bound_o      (range_bound),
      .end_o        (range_end),
      .bound_valid_o(range_bound_valid),
      .ovf_prefix_o (ovf_prefix),
      .map_done_o   (map_done),
      .map_ok_o     (map_ok),
      .map_faulted_o(map_faulted)
  );

  // TWO-LEAF INSERT
  // An insert whose start entry and boundary fall in different leaves runs
  // as two passes over the tree after its first probe. The boundary pass
  // probes {e+1, 0} on lane 0 and puts the boundary in its leaf as a plain
  // entry (or counts it up there), splitting as needed. The start pass then
  // probes again and inserts {s, L} with the boundary already counted. The
  // first probe's plan counts both passes in order, and the words of both
  // are admitted at once in the boundary pass and held until the start
  // pass has popped its own.
  //
  // A delete that one pass cannot do (entries in two leaves, both internal,
  // or an internal entry whose leaf cannot give it a successor or
  // predecessor) walks first and then runs the two passes the other way
  // round, start entry first, each removing one entry with a probe and an
  // admission of its own.
  logic                                bound_pass;  // boundary pass of a two-pass command
  logic                                bound_done;  // boundary pass done, start pass runs
  logic                                pass_more;  // another pass follows this one
  logic                                drop;  // passes of a split delete
  logic                                adm_held;  // admitted words kept for the start pass
  logic [   ADDR_W-1:0]                key_addr;  // the pass's entry {key_addr, key_len}
  logic [   CODE_W-1:0]                key_len;
  logic                                key_bound_valid;

  // WAVES IN FLIGHT
  logic                                wave_accept;
  logic [ FLIGHT_W-1:0]                flight;
  logic [MAX_WAVES-1:0][WAVE_ID_W-1:0] flight_id;  // oldest first
  logic                                offer;
  logic                                want_offer;
  logic                                tree_pending;

  assign wave_accept = wave_valid_o && wave_ready_i;

  // READ BY THE BOUND CHECKER ONLY
  // The assertions are in hem_tree_engine_check, which simulation binds here.
  /* verilator lint_off UNUSEDSIGNAL */
  logic cpl_taken;
  logic edit_done;
  logic plan_valid;
  logic walk_busy;
  logic build_start;
  logic build_insert;
  logic [MAX_STAGES-1:0] free_split;
  /* verilator lint_on UNUSEDSIGNAL */

  // DECISION REGISTERS
  logic two_leaf;  // first probe of a two-leaf insert
  logic split_start;  // decision starts the passes of a split delete
  logic needs_words;
  logic read_next;  // the decision goes on to sibling reads
  hem_status_e status;
  logic [CLASS_W-1:0] alloc_class;
  logic alloc_one;
  logic write_node;
  logic edit_tree;
  logic write_root;
  logic write_root_valid;
  logic write_default;
  logic write_ovf;
  logic [PTR_W-1:0] node_ptr;  // word of a new leaf
  hem_node_t node;
  logic [OVF_IDX_W-1:0] ovf_write_index;
  hem_free_t free_one;
  logic delta;
  logic [MAX_STAGES-1:0] split;  // insert: nodes that split
  logic root_split;
  logic [MAX_STAGES-1:0] borrow;  // delete: levels that borrow
  logic [MAX_STAGES-1:0] merge;  // delete: levels that merge
  logic shrink;
  logic joining;  // delete that leaves its leaf underfull
  logic [NUM_CLASSES-1:0][2:0] count;
  logic [NUM_CLASSES-1:0][2:0] shadow;
  logic pop_one_done;

  // PROBE AND PATH CAPTURE
  logic probe_accept;
  logic probe_done;
  logic root_seen;
  logic root_valid;
  logic [STAGE_W-1:0] root_stage;
  logic default_seen;
  logic default_valid;
  logic [1:0][MAX_STAGES-1:0] path_seen;
  hem_node_t [1:0][MAX_STAGES-1:0] path_node;
  logic [1:0][MAX_STAGES-1:0][PTR_W-1:0] path_ptr;
  logic [1:0][MAX_STAGES-1:0][COUNT_W:0] path_index;
  logic [1:0][MAX_STAGES-1:0] path_match;
  logic [1:0] path_busy;
  logic inner_touch;
  logic inner_match;
  logic inner_other;
  logic [1:0] rsp_seen;
  hem_probe_rsp_t [1:0] rsp;
  logic ovf_seen;
  logic ovf_hit;
  logic [OVF_IDX_W-1:0] ovf_index;
  logic leaf_shared;
  logic longer_found;
  hem_value_t longer_value;
  hem_value_t longer_under;
  logic bound_addr_found;
  hem_value_t bound_addr_value;
  logic [MAX_STAGES-1:0] sibling_tap;
  logic probe_retry;  // the pass probes again around an uncorrectable word
  logic probe_sibling;  // lane 1 of the next probe fetches the leaf's sibling
  logic sibling_held;  // lane 1's buffer holds that sibling's path
  logic reprobe;  // the boundary needs a probe of its own on lane 1
  logic [1:0] judge_leaf_seen;
  logic [1:0][PTR_W-1:0] judge_leaf_ptr;
  logic leaf_right;
  logic [ADDR_W-1:0] probe_start;
  logic probe_bound_valid;
  logic [LEN_W-1:0] probe_len;
  logic default_error;
  logic read_error;
  logic edit_clear;
  logic judge_error;

  assign judge_error = state_q == S_JUDGE && read_error;

  // INTERNAL ENTRY AND BOUNDARY
  logic inner_delete;
  logic [STAGE_W-1:0] inner_stage;
  hem_value_t inner_under;  // covering route of the deleted entry
  logic inner_left;
  logic bound_inner;
  logic bound_shared;  // node also on lane 0's path
  logic [STAGE_W-1:0] bound_stage;
  logic bound_last;
  logic bound_adjacent;
  hem_node_t new_leaf;

  // LEAF EDIT
  logic edit_start;
  hem_node_t edit_held;
  logic edit_started;
  logic edit_counted;  // found and count known, entries a cycle later
  logic edit_found;
  logic edit_bound_found;
  logic edit_longer_found;
  hem_value_t edit_longer_value;
  hem_value_t edit_longer_under;
  hem_value_t edit_own_under;
  logic edit_bound_addr_found;
  hem_value_t edit_bound_value;
  logic [COUNT_W:0] edit_count;
  hem_entry_t [MAX_ENTRIES+1:0] edit_entries;
  logic [MAX_ENTRIES+1:0] edit_start_slot;
  logic [MAX_ENTRIES+1:0] edit_bound_slot;

  hem_leaf_edit u_leaf_edit (
      .clk               (clk),
      .rst_n             (rst_n),
      .clear_i           (edit_clear),
      .start_i           (edit_start),
      .held_node_i       (edit_held),
      .remove_i          (remove),
      .inner_i           (inner_delete),
      .bound_above_i     (bound_inner || bound_done),
      .inner_under_i     (inner_under),
      .plain_i           (bound_pass),
      .walked_i          (drop),
      .start_addr_i      (key_addr),
      .bound_addr_i      (range_bound),
      .bound_valid_i     (key_bound_valid),
      .len_i             (key_len),
      .next_hop_i        (next_hop),
      .done_o            (edit_done),
      .counted_o         (edit_counted),
      .found_o           (edit_found),
      .bound_found_o     (edit_bound_found),
      .longer_found_o    (edit_longer_found),
      .longer_value_o    (edit_longer_value),
      .longer_under_o    (edit_longer_under),
      .own_under_o       (edit_own_under),
      .bound_addr_found_o(edit_bound_addr_found),
      .bound_value_o     (edit_bound_value),
      .new_count_o       (edit_count),
      .entries_o         (edit_entries),
      .start_slot_o      (edit_start_slot),
      .bound_slot_o      (edit_bound_slot)
  );

  // SPLIT PLAN
  logic                        plan_ready;
  logic                        plan_start;
  logic                        decide_view;  // the decision's inputs are final
  logic [ MAX_STAGES-1:0]      plan_split;
  logic [ MAX_STAGES-1:0]      plan_bound_split;
  logic                        plan_root_split;
  logic                        plan_tree_full;
  logic                        plan_alloc;
  logic [NUM_CLASSES-1:0][2:0] plan_count;
  logic [NUM_CLASSES-1:0][2:0] plan_shadow;

  // The plans need only the leaf's new count and found flag, which the edit
  // gives a cycle before its entries, so the decision and the first read
  // wave it builds make the first slot after the probe.
  assign plan_ready  = map_done && (!tree_cmd || (edit_started && edit_counted && path_busy == '0));
  assign plan_start  = state_q == S_PLAN && plan_ready;

  // The plan's last cycle already sees what the decision will see, so the
  // sibling reads are loaded a cycle ahead of it.
  assign decide_view = state_q == S_DECIDE || plan_start;

  hem_split_plan #(
      .CFG(CFG)
  ) u_split_plan (
      .clk(clk),
      .rst_n(rst_n),
      .start_i(plan_start),
      .tree_i(tree_cmd && root_seen && root_valid),
      .family_i(family),
      .root_stage_i(root_stage),
      .same_leaf_i(leaf_shared || !key_bound_valid),
      .leaf_count_i(edit_count),
      .add_start_i(!remove && !edit_found),
      .add_bound_i  (!remove && key_bound_valid && !bound_done &&
                     (path_match[1] & path_seen[1]) == '0),
      .node_i(path_node),
      .ptr_i(path_ptr),
      .valid_o(plan_valid),
      .split_o(plan_split),
      .bound_split_o(plan_bound_split),
      .root_split_o(plan_root_split),
      .tree_full_o(plan_tree_full),
      .alloc_o(plan_alloc),
      .count_o(plan_count),
      .shadow_o(plan_shadow)
  );

  // MERGE PLAN
  logic       [      COUNT_W:0]      new_count;  // leaf after the edit, successor taken out
  hem_entry_t [MAX_ENTRIES+1:0]      new_entries;
  hem_node_t                         inner_node;
  logic       [ MAX_STAGES-1:0]      merge_read;
  logic       [ MAX_STAGES-1:0]      merge_borrow;
  logic       [ MAX_STAGES-1:0]      merge_merge;
  logic                              merge_shrink;
  logic       [NUM_CLASSES-1:0][2:0] merge_count;

  hem_merge_plan #(
      .CFG(CFG)
  ) u_merge_plan (
      .clk         (clk),
      .rst_n       (rst_n),
      .tree_i      (tree_cmd && remove && root_seen && root_valid),
      .family_i    (family),
      .root_stage_i(root_stage),
      .leaf_count_i(new_count),
      .node_i      (path_node[0]),
      .sibling_i   (path_node[1]),
      .read_o      (merge_read),
      .borrow_o    (merge_borrow),
      .merge_o     (merge_merge),
      .shrink_o    (merge_shrink),
      .count_o     (merge_count)
  );

  // A delete that repairs an underfull leaf may rebuild a sibling on lane 1's
  // side, which can be the boundary's node or an ancestor of it, so a delete
  // with the boundary off lane 0's path is only carried out without repairs.
  logic bound_usable;

  assign bound_usable = bound_inner && (bound_shared || !remove || merge_read == '0);

  // OUTCOME
  logic                          walked;  // delete's walk done, entries still to go
  logic                          walk_need;
  hem_status_e                   decide_status;
  logic                          decide_replace;
  logic                          decide_split;
  logic                          decide_alloc;
  logic        [    CLASS_W-1:0] decide_class;
  logic                          decide_node;
  logic                          decide_edit;
  logic                          decide_root;
  logic                          decide_root_valid;
  logic                          decide_default;
  logic                          decide_ovf;
  logic                          decide_free;
  logic        [    CLASS_W-1:0] decide_free_class;
  logic        [      PTR_W-1:0] decide_free_ptr;
  logic                          decide_delta;
  logic        [      COUNT_W:0] edited_count;
  hem_entry_t  [MAX_ENTRIES+1:0] edited_entries;

  hem_cmd_outcome #(
      .CFG(CFG)
  ) u_outcome (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .default_i              (cmd_default),
      .overflow_i             (cmd_overflow),
      .remove_i               (remove),
      .map_ok_i               (map_ok),
      .faulted_i              (map_faulted),
      .family_i               (family),
      .len_i                  (key_len),
      .next_hop_i             (next_hop),
      .start_i                (key_addr),
      .bound_i                (range_bound),
      .bound_valid_i          (key_bound_valid),
      .plain_i                (bound_pass),
      .pass_i                 (drop),
      .root_seen_i            (root_seen),
      .tree_root_valid_i      (root_valid),
      .tree_root_stage_i      (root_stage),
      .default_seen_i         (default_seen),
      .default_present_i      (default_valid),
      .default_error_i        (default_error),
      .leaf_seen_i            (judge_leaf_seen),
      .leaf_ptr_i             (judge_leaf_ptr),
      .inner_match_i          (inner_match),
      .inner_left_i           (inner_left),
      .walked_i               (walked),
      .walk_need_i            (walk_need),
      .bound_inner_i          (bound_usable),
      .bound_last_i           (bound_last),
      .bound_adjacent_i       (bound_adjacent),
      .rsp_seen_i             (rsp_seen),
      .rsp_i                  (rsp),
      .ovf_seen_i             (ovf_seen),
      .ovf_hit_i              (ovf_hit),
      .ovf_index_i            (ovf_index),
      .edit_found_i           (edit_found),
      .edit_bound_found_i     (edit_bound_found),
      .edit_longer_found_i    (longer_found),
      .edit_longer_value_i    (longer_value),
      .edit_longer_under_i    (longer_under),
      .edit_bound_addr_found_i(bound_addr_found),
      .edit_bound_value_i     (bound_addr_value),
      .edit_count_i           (edit_count),
      .edit_entries_i         (edit_entries),
      .edit_start_slot_i      (edit_start_slot),
      .edit_bound_slot_i      (edit_bound_slot),
      .tree_full_i            (plan_tree_full),
      .status_o               (decide_status),
      .replace_o              (decide_replace),
      .split_o                (decide_split),
      .alloc_o                (decide_alloc),
      .class_o                (decide_class),
      .write_node_o           (decide_node),
      .edit_tree_o            (decide_edit),
      .write_root_o           (decide_root),
      .root_valid_o           (decide_root_valid),
      .write_default_o        (decide_default),
      .write_ovf_o            (decide_ovf),
      .free_o                 (decide_free),
      .free_class_o           (decide_free_class),
      .free_ptr_o             (decide_free_ptr),
      .delta_o                (decide_delta),
      .new_count_o            (edited_count),
      .new_entries_o          (edited_entries)
  );

  hem_internal_fix #(
      .CFG(CFG)
  ) u_internal_fix (
      .clk             (clk),
      .rst_n           (rst_n),
      .decide_i        (decide_view),
      .remove_i        (remove),
      .len_i           (tree_len),
      .bound_pass_i    (bound_pass),
      .bound_done_i    (bound_done),
      .bound_valid_i   (key_bound_valid),
      .inner_match_i   (inner_match),
      .path_seen_i     (path_seen),
      .path_match_i    (path_match),
      .path_index_i    (path_index),
      .path_ptr_i      (path_ptr),
      .path_node_i     (path_node),
      .edited_count_i  (edited_count),
      .edited_entries_i(edited_entries),
      .inner_delete_o  (inner_delete),
      .inner_stage_o   (inner_stage),
      .inner_under_o   (inner_under),
      .inner_left_o    (inner_left),
      .bound_inner_o   (bound_inner),
      .bound_shared_o  (bound_shared),
      .bound_stage_o   (bound_stage),
      .bound_last_o    (bound_last),
      .bound_adjacent_o(bound_adjacent),
      .new_count_o     (new_count),
      .new_entries_o   (new_entries),
      .inner_node_o    (inner_node),
      .new_leaf_o      (new_leaf)
  );


  hem_pass_seq u_pass_seq (
      .clk              (clk),
      .rst_n            (rst_n),
      .clear_i          (state_q == S_IDLE),
      .two_leaf_i       (state_q == S_DECIDE && two_leaf),
      .split_i          (state_q == S_DECIDE && split_start),
      .pass_end_i       (state_q == S_FREE && state_next == S_PROBE),
      .admitted_i       (state_q == S_ADMIT && adm_done_i && adm_rsp_i.ok),
      .release_i        (adm_release_o),
      .remove_i         (remove),
      .start_i          (range_start),
      .bound_i          (range_bound),
      .bound_valid_i    (range_bound_valid),
      .len_i            (tree_len),
      .bound_pass_o     (bound_pass),
      .bound_done_o     (bound_done),
      .more_o           (pass_more),
      .split_o          (drop),
      .held_o           (adm_held),
      .key_addr_o       (key_addr),
      .key_len_o        (key_len),
      .key_bound_valid_o(key_bound_valid)
  );

  // SIBLING READS
  logic [MAX_STAGES-1:0]            read_pending;
  logic [MAX_STAGES-1:0]            read_pick;
  logic [MAX_STAGES-1:0][PTR_W-1:0] read_ptr;

  hem_sibling_read #(
      .CFG      (CFG),
      .MAX_WAVES(MAX_WAVES),
      .FLIGHT_W (FLIGHT_W)
  ) u_sibling_read (
      .clk           (clk),
      .rst_n         (rst_n),
      .decide_i      (state_q == S_DECIDE),
      .decide_view_i (decide_view),
      .read_i        (state_q == S_READ),
      .reading_i     (state_q == S_READ || state_q == S_READ_WAIT),
      .read_next_i   (read_next),
      .wave_accept_i (wave_accept),
      .read_pick_i   (read_pick),
      .merge_read_i  (merge_read),
      .family_i      (family),
      .path_index_i  (path_index[0]),
      .path_node_i   (path_node[0]),
      .remove_i         (remove),
      .probe_sibling_i  (sibling_held),
      .probe_leaf_seen_i(path_seen[1][LEAF_STAGE]),
      .probe_leaf_ptr_i (path_ptr[1][LEAF_STAGE]),
      .flight_i      (flight),
      .flight_id_i   (flight_id),
      .tap_node_i    (tap_node_i[0]),
      .sibling_tap_o (sibling_tap),
      .read_pending_o(read_pending),
      .read_ptr_o    (read_ptr),
      .leaf_right_o  (leaf_right)
  );

  // RANGE WALK
  logic     [FRAMES_W-1:0] frames;
  logic                    walk_first;  // decision starts a walk before any write
  logic                    walk_after;  // the insert walks once its waves are done
  logic                    walk_enter;
  logic                    walk_launch;
  logic                    walk_delete;
  logic                    walk_done;
  logic                    walk_finished;
  logic                    walk_error;
  logic                    written;
  logic                    resume;
  hem_ctx_t                walk_ctx;
  logic                    suspend;

  assign walk_enter  = state_q != S_WALK && state_next == S_WALK;
  assign walk_launch = state_q == S_WALK && state_last_q != S_WALK;

  hem_walk_step #(
      .CFG       (CFG),
      .walk_req_t(hem_walk_req_t),
      .walk_rsp_t(hem_walk_rsp_t)
  ) u_walk_step (
      .clk             (clk),
      .rst_n           (rst_n),
      .slot_i          (slot_q),
      .grant_i         (grant_valid_i && grant_ready_o),
      .grant_ctx_i     (grant_i.ctx),
      .idle_i          (state_q == S_IDLE),
      .prep_i          (state_q == S_PREP),
      .decide_i        (state_q == S_DECIDE),
      .free_i          (state_q == S_FREE),
      .walk_i          (state_q == S_WALK),
      .enter_i         (walk_enter),
      .launch_i        (walk_launch),
      .tree_i          (tree_cmd),
      .remove_i        (remove),
      .root_valid_i    (root_valid),
      .leaf_shared_i   (leaf_shared),
      .inner_touch_i   (inner_touch),
      .inner_match_i   (inner_match),
      .inner_other_i   (inner_other),
      .drop_i          (drop),
      .bound_inner_i   (bound_inner),
      .bound_shared_i  (bound_shared),
      .bound_adjacent_i(bound_adjacent),
      .bound_valid_i   (range_bound_valid),
      .path_seen_i     (path_seen[0]),
      .path_index_i    (path_index[0]),
      .path_node_i     (path_node[0]),
      .decide_status_i (decide_status),
      .decide_replace_i(decide_replace),
      .decide_split_i  (decide_split),
      .decide_edit_i   (decide_edit),
      .two_leaf_i      (two_leaf),
      .bound_pass_i    (bound_pass),
      .inner_delete_i  (inner_delete),
      .inner_under_i   (inner_under),
      .own_under_i     (edit_own_under),
      .vrf_i           (cmd_vrf),
      .family_i        (family),
      .start_i         (range_start),
      .end_i           (range_end),
      .len_i           (tree_len),
      .next_hop_i      (next_hop),
      .wrote_i         (wave_accept && state_q == S_WRITE),
      .walk_valid_o    (walk_valid_o),
      .walk_ready_i    (walk_ready_i),
      .walk_o          (walk_o),
      .walk_done_i     (walk_done_i),
      .walk_rsp_i      (walk_rsp_i),
      .need_o          (walk_need),
      .first_o         (walk_first),
      .walked_o        (walked),
      .after_o         (walk_after),
      .suspend_o       (suspend),
      .resume_o        (resume),
      .delete_o        (walk_delete),
      .busy_o          (walk_busy),
      .done_o          (walk_done),
      .finished_o      (walk_finished),
      .error_o         (walk_error),
      .written_o       (written),
      .ctx_o           (walk_ctx),
      .frames_o        (frames)
  );

  // COMPLETION AT THE LAST TAKE
  // A lookup accepted after the bubble of the last write wave follows it
  // through every memory, so the completion and the freed words need not
  // wait for the wave to leave the pipeline. The completion goes out in the
  // cycle after the take unless words are to be freed or the command goes
  // on. It is not offered in the take cycle itself, so that no path runs
  // from the wave's ready input to the completion and free ports.
  logic                       free_pending;
  logic                       write_last;  // last write wave of the command
  logic                       write_taken;  // taken now
  logic                       cpl_at_take;
  logic                       cpl_offer;
  logic                       cpl_offered_q;

  assign write_taken = state_q == S_WRITE && wave_accept && write_last;
  assign cpl_at_take = write_taken && !free_pending && !pass_more && !walk_after;
  assign cpl_offer   = state_q == S_CPL;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_offered_q <= 1'b0;
    end else begin
      cpl_offered_q <= cpl_offer;
    end
  end

  // DECISION
  hem_decision #(
      .adm_rsp_t(hem_adm_rsp_t)
  ) u_decision (
      .clk                (clk),
      .rst_n              (rst_n),
      .idle_i             (state_q == S_IDLE),
      .prep_i             (state_q == S_PREP),
      .decide_i           (state_q == S_DECIDE),
      .judge_i            (state_q == S_JUDGE),
      .fetched_i          (read_pending == '0),
      .read_error_i       (read_error),
      .admit_i            (state_q == S_ADMIT),
      .walk_i             (state_q == S_WALK),
      .cpl_i              (cpl_offer),
      .bad_i              (cmd_bad),
      .tree_i             (tree_cmd),
      .remove_i           (remove),
      .part_i             (part),
      .key_bound_valid_i  (key_bound_valid),
      .leaf_shared_i      (leaf_shared),
      .bound_inner_i      (bound_inner),
      .bound_pass_i       (bound_pass),
      .bound_done_i       (bound_done),
      .adm_held_i         (adm_held),
      .walk_first_i       (walk_first),
      .written_i          (written),
      .decide_status_i    (decide_status),
      .decide_split_i     (decide_split),
      .decide_alloc_i     (decide_alloc),
      .decide_class_i     (decide_class),
      .decide_node_i      (decide_node),
      .decide_edit_i      (decide_edit),
      .decide_root_i      (decide_root),
      .decide_root_valid_i(decide_root_valid),
      .decide_default_i   (decide_default),
      .decide_ovf_i       (decide_ovf),
      .decide_free_class_i(decide_free_class),
      .decide_free_ptr_i  (decide_free_ptr),
      .decide_delta_i     (decide_delta),
      .new_leaf_i         (new_leaf),
      .plan_alloc_i       (plan_alloc),
      .plan_split_i       (plan_split),
      .plan_root_split_i  (plan_root_split),
      .plan_count_i       (plan_count),
      .plan_shadow_i      (plan_shadow),
      .merge_read_i       (merge_read),
      .merge_borrow_i     (merge_borrow),
      .merge_merge_i      (merge_merge),
      .merge_shrink_i     (merge_shrink),
      .merge_count_i      (merge_count),
      .ovf_index_i        (ovf_index),
      .pop_one_done_i     (pop_one_done),
      .pop_index_i        (pop_ptr_i[OVF_IDX_W-1:0]),
      .adm_done_i         (adm_done_i),
      .adm_rsp_i          (adm_rsp_i),
      .walk_done_i        (walk_done),
      .walk_error_i       (walk_error),
      .cpl_ready_i        (cpl_ready_i),
      .two_leaf_o         (two_leaf),
      .split_start_o      (split_start),
      .needs_words_o      (needs_words),
      .read_next_o        (read_next),
      .status_o           (status),
      .alloc_class_o      (alloc_class),
      .alloc_one_o        (alloc_one),
      .write_node_o       (write_node),
      .edit_tree_o        (edit_tree),
      .write_root_o       (write_root),
      .write_root_valid_o (write_root_valid),
      .write_default_o    (write_default),
      .write_ovf_o        (write_ovf),
      .node_o             (node),
      .ovf_write_index_o  (ovf_write_index),
      .free_one_o         (free_one),
      .delta_o            (delta),
      .cpl_taken_o        (cpl_taken),
      .split_o            (split),
      .root_split_o       (root_split),
      .borrow_o           (borrow),
      .merge_o            (merge),
      .shrink_o           (shrink),
      .joining_o          (joining),
      .count_o            (count),
      .shadow_o           (shadow)
  );

  // STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= S_IDLE;
    end else begin
      state_q <= state_next;
    end
  end

  // The boundary pass is planned for admission and tree full only. A command
  // that needs it is refused before any word is asked for.
  logic unused_plan;
  assign unused_plan = ^plan_bound_split;

  // WORD POPS
  logic                             pop_idle;
  logic [     PTR_W-1:0]            pop_one_ptr;
  logic [MAX_STAGES-1:0][PTR_W-1:0] left_ptr;
  logic [MAX_STAGES-1:0][PTR_W-1:0] right_ptr;
  logic [     PTR_W-1:0]            new_root_ptr;
  logic [   STAGE_W-1:0]            new_root_stage;
  logic                             decide_pops;

  assign new_root_stage = root_stage - 1'b1;
  assign decide_pops = state_q == S_DECIDE && state_next == S_POP;

  hem_pop_seq u_pop_seq (
      .clk             (clk),
      .rst_n           (rst_n),
      .admit_done_i    (state_q == S_ADMIT && adm_done_i),
      .admit_ok_i      (adm_rsp_i.ok),
      .decide_i        (decide_pops),
      .decide_one_i    (decide_status == ST_SUCCESS && decide_alloc),
      .decide_split_i  (decide_status == ST_SUCCESS && decide_edit ? plan_split : '0),
      .decide_root_i   (decide_status == ST_SUCCESS && decide_edit && plan_root_split),
      .one_i           (alloc_one),
      .split_i         (split),
      .borrow_i        (borrow),
      .merge_i         (merge),
      .root_split_i    (root_split),
      .active_i        (state_q == S_POP),
      .family_i        (family),
      .one_class_i     (alloc_class),
      .new_root_stage_i(new_root_stage),
      .pop_valid_o     (pop_valid_o),
      .pop_class_o     (pop_class_o),
      .pop_done_i      (pop_done_i),
      .pop_ptr_i       (pop_ptr_i),
      .idle_o          (pop_idle),
      .one_done_o      (pop_one_done),
      .one_ptr_o       (pop_one_ptr),
      .left_ptr_o      (left_ptr),
      .right_ptr_o     (right_ptr),
      .new_root_ptr_o  (new_root_ptr)
  );

  assign node_ptr = pop_one_ptr;
  assign adm_release_o = state_q == S_POP && pop_idle && !(bound_pass && !remove);

  // SPLIT AND MERGE CASCADE
  // The leaf after its edit is taken whole. A split leaves its halves in
  // the path buffers (left in lane 0's, right in lane 1's) and carries its
  // median up. A merge or borrow rebuilds the underfull node with its
  // sibling, and the parent is rewritten in place or carried up.
  logic       [STAGE_W-1:0] build_stage;
  logic                     build_enter;
  logic                     build_split;
  logic                     build_join;
  logic                     build_at_root;
  logic                     build_done;
  logic       [STAGE_W-1:0] parent_stage;
  logic                     parent_is_root;
  logic                     split_done;
  logic                     split_fits;
  hem_node_t                split_whole;
  hem_node_t                split_left;
  hem_node_t                split_right;
  hem_entry_t               split_median;
  logic                     join_nodes_done;
  logic                     join_parent_done;
  hem_node_t                join_first;
  hem_node_t                join_second;
  hem_node_t                join_parent;
  logic                     join_carry;

  assign build_enter = state_q != S_BUILD && state_next == S_BUILD;

  hem_cascade #(
      .CFG(CFG)
  ) u_cascade (
      .clk               (clk),
      .rst_n             (rst_n),
      .enter_i           (build_enter),
      .active_i          (state_q == S_BUILD),
      .joining_i         (joining),
      .family_i          (family),
      .root_stage_i      (root_stage),
      .wide_count_i      (new_count),
      .wide_entries_i    (new_entries),
      .leaf_i            (new_leaf),
      .path_node_i       (path_node[0]),
      .sibling_node_i    (path_node[1]),
      .path_index_i      (path_index[0]),
      .left_ptr_i        (left_ptr),
      .right_ptr_i       (right_ptr),
      .borrow_i          (borrow),
      .merge_i           (merge),
      .leaf_right_i      (leaf_right),
      .start_o           (build_start),
      .insert_o          (build_insert),
      .stage_o           (build_stage),
      .split_o           (build_split),
      .join_o            (build_join),
      .at_root_o         (build_at_root),
      .parent_stage_o    (parent_stage),
      .parent_is_root_o  (parent_is_root),
      .split_done_o      (split_done),
      .split_fits_o      (split_fits),
      .split_whole_o     (split_whole),
      .split_left_o      (split_left),
      .split_right_o     (split_right),
      .split_median_o    (split_median),
      .join_nodes_done_o (join_nodes_done),
      .join_parent_done_o(join_parent_done),
      .join_first_o      (join_first),
      .join_second_o     (join_second),
      .join_parent_o     (join_parent),
      .join_carry_o      (join_carry),
      .done_o            (build_done)
  );

  // PROBE, PATHS AND BUFFER STORES
  hem_probe_path #(
      .CFG        (CFG),
      .probe_rsp_t(hem_probe_rsp_t),
      .ovf_rsp_t  (hem_ovf_probe_rsp_t)
  ) u_probe_path (
      .clk(clk),
      .rst_n(rst_n),
      .idle_i(state_q == S_IDLE),
      .probe_i(state_q == S_PROBE),
      .plan_i(state_q == S_PLAN),
      .wave_accept_i(wave_accept),
      .wave_id_i(wave_id_i),
      .wave_done_i(wave_done_i),
      .wave_done_id_i(wave_done_id_i),
      .tree_i(tree_cmd),
      .remove_i(remove),
      .default_i(cmd_default),
      .family_i(family),
      .vrf_i(cmd_vrf),
      .key_addr_i(key_addr),
      .key_len_i(key_len),
      .key_bound_valid_i(key_bound_valid),
      .bound_i(range_bound),
      .len_i(bound_pass ? '0 : cmd_len),
      .tap_root_i(tap_root_i),
      .tap_default_i(tap_default_i),
      .tap_node_i(tap_node_i),
      .probe_rsp_i(probe_rsp_i),
      .ovf_probe_rsp_i(ovf_probe_rsp_i),
      .edit_longer_found_i(edit_longer_found),
      .edit_longer_value_i(edit_longer_value),
      .edit_longer_under_i(edit_longer_under),
      .edit_bound_addr_found_i(edit_bound_addr_found),
      .edit_bound_value_i(edit_bound_value),
      .edit_found_i(edit_found),
      .edit_bound_found_i(edit_bound_found),
      .reprobe_i(state_q == S_PLAN && plan_ready && reprobe),
      .decide_i(state_q == S_DECIDE),
      .decide_store_i         (state_q == S_DECIDE && decide_edit &&
                               (inner_delete || (bound_inner && bound_shared)) &&
                               decide_status == ST_SUCCESS),
      .decide_stage_i(inner_delete ? inner_stage : bound_stage),
      .decide_node_i(inner_node),
      .build_stage_i(build_stage),
      .build_split_i(build_split),
      .build_join_i(build_join),
      .parent_stage_i(parent_stage),
      .parent_is_root_i(parent_is_root),
      .split_done_i(split_done),
      .split_fits_i(split_fits),
      .split_whole_i(split_whole),
      .split_left_i(split_left),
      .split_right_i(split_right),
      .join_nodes_done_i(join_nodes_done),
      .join_parent_done_i(join_parent_done),
      .join_first_i(join_first),
      .join_second_i(join_second),
      .join_parent_i(join_parent),
      .join_carry_i(join_carry),
      .borrow_i(borrow),
      .merge_i(merge),
      .shrink_i(shrink),
      .sibling_tap_i(sibling_tap),
      .probe_accept_o(probe_accept),
      .probe_done_o(probe_done),
      .retry_o(probe_retry),
      .probe_start_o(probe_start),
      .probe_bound_valid_o(probe_bound_valid),
      .probe_len_o(probe_len),
      .probe_sibling_o(probe_sibling),
      .sibling_held_o(sibling_held),
      .reprobe_o(reprobe),
      .default_error_o(default_error),
      .read_error_o(read_error),
      .ecc_event_o(ecc_event_o),
      .edit_clear_o(edit_clear),
      .root_seen_o(root_seen),
      .root_valid_o(root_valid),
      .root_stage_o(root_stage),
      .default_seen_o(default_seen),
      .default_valid_o(default_valid),
      .path_seen_o(path_seen),
      .path_node_o(path_node),
      .path_ptr_o(path_ptr),
      .path_index_o(path_index),
      .path_match_o(path_match),
      .path_busy_o(path_busy),
      .inner_touch_o(inner_touch),
      .inner_match_o(inner_match),
      .inner_other_o(inner_other),
      .rsp_seen_o(rsp_seen),
      .rsp_o(rsp),
      .ovf_seen_o(ovf_seen),
      .ovf_hit_o(ovf_hit),
      .ovf_index_o(ovf_index),
      .leaf_shared_o(leaf_shared),
      .judge_leaf_seen_o(judge_leaf_seen),
      .judge_leaf_ptr_o(judge_leaf_ptr),
      .edit_start_o(edit_start),
      .edit_held_o(edit_held),
      .edit_started_o(edit_started),
      .longer_found_o(longer_found),
      .longer_value_o(longer_value),
      .longer_under_o(longer_under),
      .bound_addr_found_o(bound_addr_found),
      .bound_addr_value_o(bound_addr_value)
  );

  // DEFERRED FREE AND WRITE SET
  logic                       simple_pending;
  logic      [MAX_STAGES-1:0] left_pending;
  logic      [MAX_STAGES-1:0] right_pending;
  logic                       new_root_pending;
  logic                       link_pending;
  logic                       link_root;
  logic      [   STAGE_W-1:0] top_stage;
  logic      [   STAGE_W-1:0] root_link_stage;
  logic      [     PTR_W-1:0] root_link_ptr;
  hem_node_t                  new_root;
  logic      [MAX_STAGES-1:0] left_pick;
  logic      [MAX_STAGES-1:0] right_pick;
  logic                       new_root_pick;
  logic                       link_pick;
  logic                       inner_pick;
  logic                       inner_pending;
  logic                       inner_far;
  logic      [   STAGE_W-1:0] inner_write_stage;
  hem_node_t                  inner_write_node;
  logic      [     PTR_W-1:0] inner_write_ptr;

  hem_write_set u_write_set (
      .clk               (clk),
      .rst_n             (rst_n),
      .idle_i            (state_q == S_IDLE),
      .decide_i          (state_q == S_DECIDE),
      .write_enter_i     (state_next == S_WRITE && state_q != S_WRITE && state_q != S_BUILD),
      .write_i           (state_q == S_WRITE),
      .free_i            (state_q == S_FREE),
      .wave_accept_i     (wave_accept),
      .edit_tree_i       (edit_tree),
      .part_i            (part),
      .family_i          (family),
      .path_node_i       (path_node[0]),
      .path_ptr_i        (path_ptr),
      .read_ptr_i        (read_ptr),
      .decide_edit_i     (decide_edit),
      .decide_status_i   (decide_status),
      .decide_free_i     (decide_free),
      .free_one_i        (free_one),
      .inner_delete_i    (inner_delete),
      .inner_stage_i     (inner_stage),
      .bound_inner_i     (bound_inner),
      .bound_shared_i    (bound_shared),
      .bound_stage_i     (bound_stage),
      .inner_node_i      (inner_node),
      .build_split_i     (build_split),
      .build_join_i      (build_join),
      .build_at_root_i   (build_at_root),
      .build_stage_i     (build_stage),
      .parent_stage_i    (parent_stage),
      .parent_is_root_i  (parent_is_root),
      .split_done_i      (split_done),
      .split_fits_i      (split_fits),
      .split_median_i    (split_median),
      .join_nodes_done_i (join_nodes_done),
      .join_parent_done_i(join_parent_done),
      .join_carry_i      (join_carry),
      .borrow_i          (borrow),
      .merge_i           (merge),
      .shrink_i          (shrink),
      .left_ptr_i        (left_ptr),
      .right_ptr_i       (right_ptr),
      .new_root_ptr_i    (new_root_ptr),
      .new_root_stage_i  (new_root_stage),
      .left_pick_i       (left_pick),
      .right_pick_i      (right_pick),
      .new_root_pick_i   (new_root_pick),
      .link_pick_i       (link_pick),
      .inner_pick_i      (inner_pick),
      .simple_pending_o  (simple_pending),
      .left_pending_o    (left_pending),
      .right_pending_o   (right_pending),
      .new_root_pending_o(new_root_pending),
      .link_pending_o    (link_pending),
      .link_root_o       (link_root),
      .top_stage_o       (top_stage),
      .root_link_stage_o (root_link_stage),
      .root_link_ptr_o   (root_link_ptr),
      .new_root_o        (new_root),
      .inner_pending_o   (inner_pending),
      .inner_far_o       (inner_far),
      .inner_stage_o     (inner_write_stage),
      .inner_write_node_o(inner_write_node),
      .inner_write_ptr_o (inner_write_ptr),
      .free_split_o      (free_split),
      .free_pending_o    (free_pending),
      .free_valid_o      (free_valid_o),
      .free_ready_i      (free_ready_i),
      .free_o            (free_o)
  );

  // WAVES
  // Lane 1 of a delete's probe carries lane 0's key, and the flag that makes
  // it fetch the leaf's sibling is set on the registered wave.
  hem_wave_t wave_issued;

  always_comb begin
    wave_o = wave_issued;
    wave_o.probe[1].sibling = probe_sibling && wave_issued.probe[1].valid;
  end

  hem_wave_issue #(
      .CFG      (CFG),
      .MAX_WAVES(MAX_WAVES),
      .FLIGHT_W (FLIGHT_W)
  ) u_wave_issue (
      .clk               (clk),
      .rst_n             (rst_n),
      .wave_valid_o      (wave_valid_o),
      .wave_soon_o       (wave_soon_o),
      .wave_ready_i      (wave_ready_i),
      .wave_accept_i     (wave_accept),
      .wave_o            (wave_issued),
      .wave_id_i         (wave_id_i),
      .wave_done_i       (wave_done_i),
      .wave_done_id_i    (wave_done_id_i),
      .flight_o          (flight),
      .flight_id_o       (flight_id),
      .offer_o           (offer),
      .want_offer_o      (want_offer),
      .tree_pending_o    (tree_pending),
      .write_last_o      (write_last),
      .probe_i           (state_q == S_PROBE),
      .read_i            (state_q == S_READ || state_q == S_DECIDE),
      .read_cancel_i     (state_q == S_DECIDE && !read_next),
      .write_i           (state_q == S_WRITE),
      .edit_tree_i       (edit_tree),
      .simple_pending_i  (simple_pending),
      .read_pending_i    (read_pending),
      .left_pending_i    (left_pending),
      .right_pending_i   (right_pending),
      .new_root_pending_i(new_root_pending),
      .link_pending_i    (link_pending),
      .default_i         (cmd_default),
      .overflow_i        (cmd_overflow),
      .remove_i          (remove),
      .vrf_i             (cmd_vrf),
      .family_i          (family),
      .len_i             (probe_len),
      .next_hop_i        (next_hop),
      .start_i           (probe_start),
      .bound_i           (range_bound),
      .bound_valid_i     (probe_bound_valid),
      .ovf_prefix_i      (ovf_prefix),
      .write_node_i      (write_node),
      .write_root_i      (write_root),
      .root_valid_i      (write_root_valid),
      .write_default_i   (write_default),
      .write_ovf_i       (write_ovf),
      .node_ptr_i        (node_ptr),
      .node_i            (node),
      .ovf_index_i       (ovf_write_index),
      .read_ptr_i        (read_ptr),
      .link_root_i       (link_root),
      .inner_pending_i   (inner_pending),
      .inner_alone_i     (inner_far),
      .inner_stage_i     (inner_write_stage),
      .inner_ptr_i       (inner_write_ptr),
      .inner_node_i      (inner_write_node),
      .left_node_i       (path_node[0]),
      .right_node_i      (path_node[1]),
      .left_ptr_i        (left_ptr),
      .right_ptr_i       (right_ptr),
      .top_stage_i       (top_stage),
      .top_ptr_i         (path_ptr[0][top_stage]),
      .new_root_i        (new_root),
      .new_root_stage_i  (new_root_stage),
      .new_root_ptr_i    (new_root_ptr),
      .root_link_stage_i (root_link_stage),
      .root_link_ptr_i   (root_link_ptr),
      .read_pick_o       (read_pick),
      .left_pick_o       (left_pick),
      .right_pick_o      (right_pick),
      .new_root_pick_o   (new_root_pick),
      .link_pick_o       (link_pick),
      .inner_pick_o      (inner_pick)
  );

  // CONTROL
  always_comb begin
    state_next = state_q;
    case (state_q)
      S_IDLE:       if (grant_valid_i && grant_ready_o) state_next = S_SETUP;
      S_SETUP:      state_next = S_PREP;
      S_PREP: begin
        if (cmd_bad) begin
          state_next = S_CPL;
        end else if (resume) begin
          state_next = S_WALK;
        end else begin
          state_next = S_PROBE;
        end
      end
      S_PROBE:      if (wave_accept) state_next = S_PROBE_WAIT;
      S_PROBE_WAIT: if (probe_done) state_next = probe_retry ? S_PROBE : S_PLAN;
      S_PLAN:       if (plan_ready) state_next = reprobe ? S_PROBE : S_DECIDE;
      S_DECIDE: begin
        if (decide_status != ST_SUCCESS) begin
          state_next = adm_held ? S_POP : S_CPL;
        end else if (two_leaf || split_start) begin
          state_next = S_PROBE;
        end else if (walk_first) begin
          state_next = S_WALK;
        end else if (adm_held) begin
          state_next = S_POP;
        end else if (needs_words) begin
          state_next = S_ADMIT;
        end else if (read_next) begin
          state_next = read_pending != '0 ? S_READ : S_ADMIT;
        end else if (decide_edit) begin
          state_next = S_BUILD;
        end else begin
          state_next = S_WRITE;
        end
      end
      S_READ:       if (read_pending == '0 && !offer) state_next = S_READ_WAIT;
      S_READ_WAIT:  if (flight == '0) state_next = S_JUDGE;
      S_JUDGE:      state_next = read_error ? S_CPL : S_ADMIT;
      S_ADMIT: begin
        if (adm_done_i) begin
          state_next = adm_rsp_i.ok ? S_POP : S_CPL;
        end
      end
      S_POP: begin
        if (pop_idle) begin
          if (status != ST_SUCCESS) begin
            state_next = S_CPL;
          end else begin
            state_next = edit_tree ? S_BUILD : S_WRITE;
          end
        end
      end
      S_BUILD:      if (build_done) state_next = S_WRITE;
      S_WRITE: begin
        if (cpl_at_take) begin
          state_next = S_CPL;
        end else if (write_taken ||
                     (!offer && !want_offer && !(edit_tree ? tree_pending : simple_pending))) begin
          state_next = S_FREE;
        end
      end
      S_FREE: begin
        if (!free_valid_o) begin
          if (pass_more) begin
            state_next = S_PROBE;
          end else begin
            state_next = walk_after ? S_WALK : S_CPL;
          end
        end
      end
      S_WALK: begin
        if (walk_done) begin
          if (walk_error) begin
            state_next = S_CPL;
          end else if (!walk_finished) begin
            state_next = S_STEP;
          end else if (walk_delete) begin
            state_next = S_PROBE;
          end else begin
            state_next = S_CPL;
          end
        end
      end
      S_CPL:        if (cpl_ready_i) state_next = S_STEP;
      S_STEP:       state_next = S_IDLE;
      default:      state_next = S_IDLE;
    endcase
  end

  // SCHEDULER, MAP AND ALLOCATOR PORTS
  hem_engine_ports #(
      .CFG(CFG)
  ) u_ports (
      .clk            (clk),
      .rst_n          (rst_n),
      .slot_i         (slot_q),
      .grant_valid_i  (grant_valid_i),
      .grant_ready_o  (grant_ready_o),
      .idle_i         (state_q == S_IDLE),
      .decide_i       (state_q == S_DECIDE || judge_error),
      .admit_i        (state_q == S_ADMIT),
      .last_admit_i   (state_last_q == S_ADMIT),
      .walk_i         (state_q == S_WALK),
      .cpl_i          (cpl_offer),
      .last_cpl_i     (cpl_offered_q),
      .step_i         (state_q == S_STEP),
      .part_i         (part),
      .vrf_i          (cmd_vrf),
      .cookie_i       (cookie),
      .remove_i       (remove),
      .status_i       (status),
      .frames_i       (frames),
      .suspend_i      (suspend),
      .walk_ctx_i     (walk_ctx),
      .delta_i        (delta),
      .map_faulted_i  (map_faulted),
      .decide_status_i(judge_error ? ST_ECC_ERROR : decide_status),
      .written_i      (written),
      .walk_launch_i  (walk_launch),
      .walk_done_i    (walk_done),
      .walk_error_i   (walk_error),
      .probe_accept_i (probe_accept),
      .wave_valid_i   (wave_valid_o),
      .wave_ready_i   (wave_ready_i),
      .edit_tree_i    (edit_tree),
      .alloc_class_i  (alloc_class),
      .count_i        (count),
      .shadow_i       (shadow),
      .adm_done_i     (adm_done_i),
      .adm_ok_i       (adm_rsp_i.ok),
      .engine_vrf_o   (engine_vrf_o),
      .cpl_valid_o    (cpl_valid_o),
      .cpl_ready_i    (cpl_ready_i),
      .cpl_o          (cpl_o),
      .step_valid_o   (step_valid_o),
      .step_o         (step_o),
      .fault_o        (fault_o),
      .route_delta_o  (route_delta_o),
      .adm_valid_o    (adm_valid_o),
      .adm_o          (adm_o)
  );

endmodule
