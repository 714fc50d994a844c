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
    output hem_vrf_use_t                                            fault_o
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
    S_DRAIN      = 5'd14,
    S_FREE       = 5'd15,
    S_CPL        = 5'd16,
    S_STEP       = 5'd17,
    S_WALK       = 5'd18
  } state_e;

  // Step of a command that a resume grant returns to.
  localparam int unsigned PHASE_W = 2;
  localparam logic [PHASE_W-1:0] WALK_INSERT = 2'd1;  // structure done, walk [s, e]
  localparam logic [PHASE_W-1:0] WALK_REPLACE = 2'd2;  // walk only
  localparam logic [PHASE_W-1:0] WALK_DELETE = 2'd3;  // walk, then remove the entries

  typedef enum logic [1:0] {
    KIND_TREE    = 2'd0,
    KIND_DEFAULT = 2'd1,
    KIND_OVF     = 2'd2
  } kind_e;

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

  // COMMAND
  logic     [PART_W-1:0] part_q;
  hem_cmd_t              cmd_q;
  logic                  remove_q;
  logic     [CODE_W-1:0] len_q;

  assign remove_q = cmd_q.opcode == OP_DELETE;
  assign len_q    = cmd_q.len[CODE_W-1:0];

  always_ff @(posedge clk) begin
    if (grant_valid_i && grant_ready_o) begin
      part_q <= grant_i.partition;
      cmd_q  <= grant_i.cmd;
    end
  end

  logic unused_cmd;
  assign unused_cmd = ^{cmd_q.rsvd0, cmd_q.rsvd1, cmd_q.rsvd2};

  // COMMAND CHECKS AND RANGE
  logic               bad_q;
  logic               default_q;
  logic               overflow_q;
  kind_e              kind;
  logic  [ADDR_W-1:0] start_q;
  logic  [ADDR_W-1:0] bound_q;
  logic  [ADDR_W-1:0] end_q;
  logic               bound_valid_q;
  logic  [ KEY_W-1:0] ovf_prefix_q;

  hem_cmd_range #(
      .CFG(CFG)
  ) u_cmd_range (
      .clk          (clk),
      .rst_n        (rst_n),
      .cmd_i        (cmd_q),
      .setup_i      (state_q == S_SETUP),
      .prep_i       (state_q == S_PREP),
      .bad_o        (bad_q),
      .default_o    (default_q),
      .overflow_o   (overflow_q),
      .start_o      (start_q),
      .bound_o      (bound_q),
      .end_o        (end_q),
      .bound_valid_o(bound_valid_q),
      .ovf_prefix_o (ovf_prefix_q)
  );

  always_comb begin
    if (default_q) begin
      kind = KIND_DEFAULT;
    end else if (overflow_q) begin
      kind = KIND_OVF;
    end else begin
      kind = KIND_TREE;
    end
  end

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
  logic              bound_pass_q;  // boundary pass of a two-pass command
  logic              bound_done_q;  // boundary pass done, start pass runs
  logic              pass_more;  // another pass follows this one
  logic              drop_q;  // passes of a split delete
  logic              adm_held_q;  // admitted words kept for the start pass
  logic [ADDR_W-1:0] key_addr;  // the pass's entry {key_addr, key_len}
  logic [CODE_W-1:0] key_len;
  logic              key_bound_valid;

  // PARTITION QUERY
  logic              query_pending_q;
  logic              map_done_q;
  logic              map_ok_q;
  logic              map_faulted_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      query_pending_q <= 1'b0;
      map_done_q      <= 1'b0;
      map_ok_q        <= 1'b0;
      map_faulted_q   <= 1'b0;
    end else if (state_q == S_PREP) begin
      query_pending_q <= !bad_q;
      map_done_q      <= 1'b0;
      map_ok_q        <= 1'b0;
    end else if (query_pending_q && part_answer_i.valid) begin
      query_pending_q <= 1'b0;
      map_done_q      <= 1'b1;
      map_ok_q        <= part_answer_i.ok && part_answer_i.partition == part_q;
      map_faulted_q   <= part_answer_i.faulted;
    end
  end

  assign part_query_o = '{valid: query_pending_q, vrf: cmd_q.vrf, partition: '0};

  // WAVES IN FLIGHT
  logic                                wave_accept;
  logic [ FLIGHT_W-1:0]                flight_q;
  logic [MAX_WAVES-1:0][WAVE_ID_W-1:0] flight_id_q;  // oldest first
  logic                                offer_q;
  logic                                want_offer;
  logic                                tree_pending;

  assign wave_accept = wave_valid_o && wave_ready_i;

  // PROBE WAVE
  logic                 probe_accept;
  logic                 probe_live_q;
  logic                 probe_done;
  logic [WAVE_ID_W-1:0] probe_id_q;

  assign probe_accept = wave_accept && state_q == S_PROBE;
  assign probe_done   = probe_live_q && wave_done_i && wave_done_id_i == probe_id_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      probe_live_q <= 1'b0;
    end else if (probe_accept) begin
      probe_live_q <= 1'b1;
    end else if (probe_done) begin
      probe_live_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (probe_accept) begin
      probe_id_q <= wave_id_i;
    end
  end

  // PATH CAPTURE
  // Lane 0 follows {s, L} and lane 1 the boundary {e+1, 0}. Taps of the
  // wave's last cycle are still taken, since its done may coincide with the
  // last tap.
  logic           [1:0]                            root_seen;
  hem_root_t      [1:0]                            root;
  logic           [1:0]                            default_seen;
  hem_default_t   [1:0]                            dflt;
  logic           [1:0]                            leaf_tap;
  hem_node_t      [1:0]                            leaf_tap_node;
  logic           [1:0][MAX_STAGES-1:0]            path_seen;
  hem_node_t      [1:0][MAX_STAGES-1:0]            path_node;
  logic           [1:0][MAX_STAGES-1:0][PTR_W-1:0] path_ptr;
  logic           [1:0][MAX_STAGES-1:0][COUNT_W:0] path_index;
  logic           [1:0][MAX_STAGES-1:0]            path_match;
  logic           [1:0]                            path_busy;
  logic           [1:0]                            inner_touch;
  logic           [1:0]                            inner_match;
  logic           [1:0]                            inner_other;
  logic           [1:0]                            rsp_seen;
  hem_probe_rsp_t [1:0]                            rsp;
  logic           [1:0][    ADDR_W-1:0]            probe_key;
  logic           [1:0][    CODE_W-1:0]            probe_code;
  logic           [1:0]                            store;
  logic           [1:0][   STAGE_W-1:0]            store_stage;
  hem_node_t      [1:0]                            store_node;
  logic           [1:0]                            inner_longer;
  hem_value_t     [1:0]                            inner_longer_value;
  hem_value_t     [1:0]                            inner_longer_under;
  logic           [1:0]                            inner_bound_addr;
  hem_value_t     [1:0]                            inner_bound_value;

  assign probe_key[0]  = key_addr;
  assign probe_code[0] = key_len;
  assign probe_key[1]  = key_bound_valid ? bound_q : key_addr;
  assign probe_code[1] = key_bound_valid ? '0 : key_len;

  // Lane 1 serves the plan and the boundary value only.
  logic unused_lane1;
  assign unused_lane1 = ^{root_seen[1], root[1], default_seen[1], dflt[1], leaf_tap[1],
                          leaf_tap_node[1], inner_touch[1], inner_match[1], inner_other[1],
                          path_index[1], inner_longer[1], inner_longer_value[1],
                          inner_longer_under[1], inner_bound_addr[0], inner_bound_value[0]};

  for (genvar lane = 0; lane < 2; lane++) begin : g_capture
    hem_path_capture #(
        .CFG         (CFG),
        .RANGE_CHECKS(lane == 0)
    ) u_capture (
        .clk            (clk),
        .rst_n          (rst_n),
        .clear_i        (probe_accept),
        .enable_i       (probe_live_q),
        .wave_i         (probe_id_q),
        .family_i       (cmd_q.family),
        .key_i          (probe_key[lane]),
        .code_i         (probe_code[lane]),
        .start_addr_i   (key_addr),
        .bound_addr_i   (bound_q),
        .bound_valid_i  (key_bound_valid),
        .len_i          (key_len),
        .tap_root_i     (tap_root_i[lane]),
        .tap_default_i  (tap_default_i[lane]),
        .tap_node_i     (tap_node_i[lane]),
        .probe_rsp_i    (probe_rsp_i[lane]),
        .store_i        (store[lane]),
        .store_stage_i  (store_stage[lane]),
        .store_node_i   (store_node[lane]),
        .root_seen_o    (root_seen[lane]),
        .root_o         (root[lane]),
        .default_seen_o (default_seen[lane]),
        .default_o      (dflt[lane]),
        .leaf_tap_o     (leaf_tap[lane]),
        .leaf_tap_node_o(leaf_tap_node[lane]),
        .seen_o         (path_seen[lane]),
        .node_o         (path_node[lane]),
        .ptr_o          (path_ptr[lane]),
        .index_o        (path_index[lane]),
        .match_o        (path_match[lane]),
        .busy_o         (path_busy[lane]),
        .inner_touch_o  (inner_touch[lane]),
        .inner_match_o  (inner_match[lane]),
        .inner_other_o  (inner_other[lane]),
        .rsp_seen_o     (rsp_seen[lane]),
        .rsp_o          (rsp[lane]),
        .longer_o       (inner_longer[lane]),
        .longer_value_o (inner_longer_value[lane]),
        .longer_under_o (inner_longer_under[lane]),
        .bound_addr_o   (inner_bound_addr[lane]),
        .bound_value_o  (inner_bound_value[lane])
    );
  end

  logic               ovf_seen_q;
  hem_ovf_probe_rsp_t ovf_rsp_q;
  logic               ovf_hit;

  assign ovf_hit = probe_live_q && ovf_probe_rsp_i.valid && ovf_probe_rsp_i.wave == probe_id_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ovf_seen_q <= 1'b0;
    end else if (probe_accept) begin
      ovf_seen_q <= 1'b0;
    end else if (ovf_hit) begin
      ovf_seen_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (ovf_hit) begin
      ovf_rsp_q <= ovf_probe_rsp_i;
    end
  end

  // The entry is rewritten from the command, so only hit and index are kept.
  logic unused_ovf;
  assign unused_ovf = ^{ovf_rsp_q.valid, ovf_rsp_q.wave, ovf_rsp_q.entry};

  // INTERNAL ENTRY AND BOUNDARY
  logic                         inner_delete;
  logic       [    STAGE_W-1:0] inner_stage;
  hem_value_t                   inner_under;  // covering route of the deleted entry
  logic                         inner_left;
  logic                         bound_inner;
  logic                         bound_shared;  // node also on lane 0's path
  logic       [    STAGE_W-1:0] bound_stage;
  logic                         bound_last;
  logic                         bound_adjacent;
  hem_node_t                    new_leaf;

  // LEAF EDIT
  // The edit starts in the cycle of lane 0's leaf tap, so that it is done
  // by the slot that follows the probe wave. An empty tree edits an empty
  // leaf once the wave is done.
  logic                         edit_start;
  hem_node_t                    edit_node;
  hem_node_t                    edit_held;
  logic                         edit_started_q;
  logic                         edit_done;
  logic                         edit_found;
  logic                         edit_bound_found;
  logic                         edit_longer_found;
  hem_value_t                   edit_longer_value;
  hem_value_t                   edit_longer_under;
  hem_value_t                   edit_own_under;
  logic                         edit_bound_addr_found;
  hem_value_t                   edit_bound_value;
  logic       [      COUNT_W:0] edit_count;
  hem_entry_t [MAX_ENTRIES+1:0] edit_entries;
  logic       [MAX_ENTRIES+1:0] edit_start_slot;
  logic       [MAX_ENTRIES+1:0] edit_bound_slot;

  assign edit_start = kind == KIND_TREE && !edit_started_q &&
      (leaf_tap[0] || (state_q == S_PLAN && !path_seen[0][LEAF_STAGE]));
  assign edit_node = leaf_tap[0] ? leaf_tap_node[0] : '0;
  assign edit_held = path_seen[0][LEAF_STAGE] ? path_node[0][LEAF_STAGE] : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      edit_started_q <= 1'b0;
    end else if (probe_accept) begin
      edit_started_q <= 1'b0;
    end else if (edit_start) begin
      edit_started_q <= 1'b1;
    end
  end

  hem_leaf_edit u_leaf_edit (
      .clk               (clk),
      .rst_n             (rst_n),
      .clear_i           (probe_accept),
      .start_i           (edit_start),
      .node_i            (edit_node),
      .held_node_i       (edit_held),
      .remove_i          (remove_q),
      .inner_i           (inner_delete),
      .bound_above_i     (bound_inner || bound_done_q),
      .inner_under_i     (inner_under),
      .plain_i           (bound_pass_q),
      .walked_i          (drop_q),
      .start_addr_i      (key_addr),
      .bound_addr_i      (bound_q),
      .bound_valid_i     (key_bound_valid),
      .len_i             (key_len),
      .next_hop_i        (cmd_q.next_hop),
      .done_o            (edit_done),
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
  logic                        plan_valid;
  logic                        leaf_shared;
  logic [ MAX_STAGES-1:0]      plan_split;
  logic [ MAX_STAGES-1:0]      plan_bound_split;
  logic                        plan_root_split;
  logic                        plan_tree_full;
  logic                        plan_alloc;
  logic [NUM_CLASSES-1:0][2:0] plan_count;
  logic [NUM_CLASSES-1:0][2:0] plan_shadow;

  assign plan_ready = map_done_q && (kind != KIND_TREE ||
      (edit_started_q && edit_done && path_busy == '0));
  assign plan_start = state_q == S_PLAN && plan_ready;

  // The plan's last cycle already sees what the decision will see, so the
  // sibling reads can be offered a cycle ahead of it.
  assign decide_view = state_q == S_DECIDE || plan_start;

  assign leaf_shared = path_seen[0][LEAF_STAGE] && path_seen[1][LEAF_STAGE] &&
      path_ptr[0][LEAF_STAGE] == path_ptr[1][LEAF_STAGE];

  hem_split_plan #(
      .CFG(CFG)
  ) u_split_plan (
      .clk(clk),
      .rst_n(rst_n),
      .start_i(plan_start),
      .tree_i(kind == KIND_TREE && root_seen[0] && root[0].valid),
      .family_i(cmd_q.family),
      .root_stage_i(root[0].stage),
      .same_leaf_i(leaf_shared || !key_bound_valid),
      .leaf_count_i(edit_count),
      .add_start_i(!remove_q && !edit_found),
      .add_bound_i  (!remove_q && key_bound_valid && !bound_done_q &&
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
      .tree_i      (kind == KIND_TREE && remove_q && root_seen[0] && root[0].valid),
      .family_i    (cmd_q.family),
      .root_stage_i(root[0].stage),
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

  assign bound_usable = bound_inner && (bound_shared || !remove_q || merge_read == '0);

  // Sibling of each path node, left of it unless it is its parent's first
  // child. A level without a parent gives an unused pointer.
  logic [MAX_STAGES-1:0][PTR_W-1:0] sibling_ptr;

  always_comb begin
    sibling_ptr = '0;
    for (int unsigned stage = 1; stage < MAX_STAGES; stage++) begin
      for (int unsigned j = 0; j < MAX_CHILDREN; j++) begin
        if (path_index[0][stage-1] != '0 && (COUNT_W + 1)'(j) + 1'b1 == path_index[0][stage-1]) begin
          sibling_ptr[stage] = path_node[0][stage-1].children[j];
        end
        if (path_index[0][stage-1] == '0 && j == 1) begin
          sibling_ptr[stage] = path_node[0][stage-1].children[j];
        end
      end
    end
  end

  // VALUES AT s AND e+1
  // A new entry takes the value at its address, from the leaf or else from
  // an internal entry that shares the address.
  logic       longer_found;
  hem_value_t longer_value;
  hem_value_t longer_under;
  logic       bound_addr_found;
  hem_value_t bound_addr_value;

  assign longer_found     = edit_longer_found || inner_longer[0];
  assign longer_value     = edit_longer_found ? edit_longer_value : inner_longer_value[0];
  assign longer_under     = edit_longer_found ? edit_longer_under : inner_longer_under[0];
  assign bound_addr_found = edit_bound_addr_found || inner_bound_addr[1];
  assign bound_addr_value = edit_bound_addr_found ? edit_bound_value : inner_bound_value[1];

  // OUTCOME
  logic                          walked_q;  // delete's walk done, entries still to go
  logic                          walk_need;
  hem_status_e                   decide_status;
  logic                          decide_replace;
  logic                          decide_split;
  logic                          split_start;  // decision starts the passes of a split delete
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
      .default_i              (default_q),
      .overflow_i             (overflow_q),
      .remove_i               (remove_q),
      .map_ok_i               (map_ok_q),
      .faulted_i              (map_faulted_q),
      .family_i               (cmd_q.family),
      .len_i                  (key_len),
      .next_hop_i             (cmd_q.next_hop),
      .start_i                (key_addr),
      .bound_i                (bound_q),
      .bound_valid_i          (key_bound_valid),
      .plain_i                (bound_pass_q),
      .pass_i                 (drop_q),
      .root_seen_i            (root_seen[0]),
      .tree_root_valid_i      (root[0].valid),
      .tree_root_stage_i      (root[0].stage),
      .default_seen_i         (default_seen[0]),
      .default_present_i      (dflt[0].valid),
      .leaf_seen_i            ({path_seen[1][LEAF_STAGE], path_seen[0][LEAF_STAGE]}),
      .leaf_ptr_i             ({path_ptr[1][LEAF_STAGE], path_ptr[0][LEAF_STAGE]}),
      .inner_match_i          (inner_match[0]),
      .inner_left_i           (inner_left),
      .walked_i               (walked_q),
      .walk_need_i            (walk_need),
      .bound_inner_i          (bound_usable),
      .bound_last_i           (bound_last),
      .bound_adjacent_i       (bound_adjacent),
      .rsp_seen_i             (rsp_seen),
      .rsp_i                  (rsp),
      .ovf_seen_i             (ovf_seen_q),
      .ovf_hit_i              (ovf_rsp_q.hit),
      .ovf_index_i            (ovf_rsp_q.index),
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
      .remove_i        (remove_q),
      .len_i           (len_q),
      .bound_pass_i    (bound_pass_q),
      .bound_done_i    (bound_done_q),
      .bound_valid_i   (key_bound_valid),
      .inner_match_i   (inner_match[0]),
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


  logic                        needs_words;

  logic                        two_leaf;  // first probe of a two-leaf insert
  logic [NUM_CLASSES-1:0][2:0] total_count_q;  // words of both passes
  logic [NUM_CLASSES-1:0][2:0] total_shadow_q;

  assign two_leaf = decide_status == ST_SUCCESS && kind == KIND_TREE && !remove_q && decide_edit &&
      key_bound_valid && !leaf_shared && !bound_inner && !bound_pass_q && !bound_done_q;
  assign needs_words = decide_alloc ||
      (decide_edit && !remove_q && (bound_pass_q ? total_count_q != '0 : plan_alloc));

  always_ff @(posedge clk) begin
    if (state_q == S_DECIDE && two_leaf) begin
      total_count_q  <= plan_count;
      total_shadow_q <= plan_shadow;
    end
  end

  hem_pass_seq u_pass_seq (
      .clk              (clk),
      .rst_n            (rst_n),
      .clear_i          (state_q == S_IDLE),
      .two_leaf_i       (state_q == S_DECIDE && two_leaf),
      .split_i          (state_q == S_DECIDE && split_start),
      .pass_end_i       (state_q == S_FREE && state_next == S_PROBE),
      .admitted_i       (state_q == S_ADMIT && adm_done_i && adm_rsp_i.ok),
      .release_i        (adm_release_o),
      .remove_i         (remove_q),
      .start_i          (start_q),
      .bound_i          (bound_q),
      .bound_valid_i    (bound_valid_q),
      .len_i            (len_q),
      .bound_pass_o     (bound_pass_q),
      .bound_done_o     (bound_done_q),
      .more_o           (pass_more),
      .split_o          (drop_q),
      .held_o           (adm_held_q),
      .key_addr_o       (key_addr),
      .key_len_o        (key_len),
      .key_bound_valid_o(key_bound_valid)
  );

  // SIBLING READS
  // Siblings land in lane 1's path buffer, which a delete no longer needs
  // once its leaf is known to be shared. The first read wave is offered from
  // the plan's last cycle, so that it takes the slot right after the probe,
  // and may be taken while the decision is made.
  logic                             read_next;  // the decision goes on to sibling reads
  logic [MAX_STAGES-1:0]            read_pending_q;
  logic [MAX_STAGES-1:0]            read_pick_q;
  logic [MAX_STAGES-1:0][PTR_W-1:0] read_ptr_q;
  logic [MAX_STAGES-1:0]            sibling_tap;
  logic                             sibling_wave;

  always_comb begin
    sibling_wave = 1'b0;
    for (int unsigned i = 0; i < MAX_WAVES; i++) begin
      for (int unsigned stage = 0; stage < MAX_STAGES; stage++) begin
        if (FLIGHT_W'(i) < flight_q && tap_node_i[0][cmd_q.family][stage].wave == flight_id_q[i]) begin
          sibling_wave = 1'b1;
        end
      end
    end
    for (int unsigned stage = 0; stage < MAX_STAGES; stage++) begin
      sibling_tap[stage] = (state_q == S_READ || state_q == S_READ_WAIT) && sibling_wave &&
          tap_node_i[0][cmd_q.family][stage].valid && read_ptr_q[stage] ==
          tap_node_i[0][cmd_q.family][stage].ptr;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pending_q <= '0;
    end else if (state_q == S_DECIDE) begin
      read_pending_q <= read_next ? merge_read & ~(wave_accept ? read_pick_q : '0) : '0;
    end else if (wave_accept && state_q == S_READ) begin
      read_pending_q <= read_pending_q & ~read_pick_q;
    end
  end

  // RANGE WALK
  logic       [FRAMES_W-1:0] frames_q;

  // The walk rewrites the values of [s, e] that lie outside the leaf the
  // command edits. An insert walks after its own writes and a delete before
  // them, so that every address changes its answer once. A replace that
  // reaches beyond its leaf is a walk only.
  logic                      rightmost;  // lane 0's leaf is the last of the tree
  logic                      walk_skip;  // delete whose leaf holds all of [s, e]
  logic                      walk_first;  // decision starts a walk before any write
  logic                      walk_after_q;  // the insert walks once its waves are done
  logic                      walk_enter;
  logic                      walk_launch;
  logic                      walk_from_start_q;
  logic       [ PHASE_W-1:0] walk_phase_q;
  hem_value_t                walk_value_q;
  logic                      walk_done;
  logic                      walk_finished;
  logic                      walk_error;
  logic                      walk_busy;
  logic                      written;
  logic                      resume;
  logic       [ PHASE_W-1:0] resume_phase;
  hem_ctx_t                  walk_ctx;
  logic                      suspend_q;

  always_comb begin
    rightmost = 1'b1;
    for (int unsigned stage = 0; stage < LEAF_STAGE; stage++) begin
      if (path_seen[0][stage] && path_index[0][stage] != (COUNT_W + 1)'(path_node[0][stage].count))
      begin
        rightmost = 1'b0;
      end
    end
  end

  // A delete whose boundary is held in an internal node on lane 0's path,
  // with no other internal entry of the path in [s, e+1], finds every entry
  // of [s, e] in lane 0's leaf, and the leaf edit gives them their value.
  assign walk_skip = remove_q && !drop_q && bound_inner && bound_shared && bound_adjacent &&
      !inner_match[0] && !inner_other[0];
  assign walk_need = kind == KIND_TREE && root[0].valid &&
      (((!leaf_shared || inner_touch[0]) && !walk_skip) || (!bound_valid_q && !rightmost));
  assign walk_first = decide_status == ST_SUCCESS &&
      (decide_replace || (remove_q && (walk_need || decide_split) && !walked_q));
  assign split_start = decide_status == ST_SUCCESS && decide_split && !walk_first;
  assign read_next = decide_status == ST_SUCCESS && !two_leaf && !split_start && !walk_first &&
      !adm_held_q && !needs_words && decide_edit && remove_q && merge_read != '0;
  assign walk_enter = state_q != S_WALK && state_next == S_WALK;
  assign walk_launch = state_q == S_WALK && state_last_q != S_WALK;

  always_ff @(posedge clk) begin
    if (walk_enter) begin
      walk_from_start_q <= state_q != S_PREP;
      if (state_q == S_PREP) begin
        walk_phase_q <= resume_phase;
      end else if (state_q == S_FREE) begin
        walk_phase_q <= WALK_INSERT;
      end else begin
        walk_phase_q <= decide_replace ? WALK_REPLACE : WALK_DELETE;
      end
      if (decide_replace || state_q == S_FREE) begin
        walk_value_q <= '{len: len_q, next_hop: cmd_q.next_hop};
      end else begin
        walk_value_q <= inner_delete ? inner_under : edit_own_under;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walked_q     <= 1'b0;
      walk_after_q <= 1'b0;
      suspend_q    <= 1'b0;
    end else if (state_q == S_IDLE) begin
      walked_q     <= 1'b0;
      walk_after_q <= 1'b0;
      suspend_q    <= 1'b0;
    end else begin
      if (state_q == S_DECIDE) begin
        walk_after_q <= decide_status == ST_SUCCESS && !remove_q && decide_edit && walk_need &&
            !two_leaf && !bound_pass_q;
      end
      if (state_q == S_WALK && walk_done) begin
        walked_q  <= walk_finished && walk_phase_q == WALK_DELETE;
        suspend_q <= !walk_finished && !walk_error;
      end
    end
  end

  hem_walk_ctrl u_walk_ctrl (
      .clk           (clk),
      .rst_n         (rst_n),
      .grant_i       (grant_valid_i && grant_ready_o),
      .grant_ctx_i   (grant_i.ctx),
      .launch_i      (walk_launch),
      .launch_first_i(walk_from_start_q),
      .launch_phase_i(walk_phase_q),
      .launch_below_i(walk_phase_q == WALK_INSERT),
      .launch_value_i(walk_value_q),
      .vrf_i         (cmd_q.vrf),
      .family_i      (cmd_q.family),
      .start_i       (start_q),
      .end_i         (end_q),
      .len_i         (len_q),
      .frames_i      (frames_q),
      .wrote_i       (wave_accept && state_q == S_WRITE),
      .walk_valid_o  (walk_valid_o),
      .walk_ready_i  (walk_ready_i),
      .walk_o        (walk_o),
      .walk_done_i   (walk_done_i),
      .walk_rsp_i    (walk_rsp_i),
      .resume_o      (resume),
      .resume_phase_o(resume_phase),
      .busy_o        (walk_busy),
      .done_o        (walk_done),
      .finished_o    (walk_finished),
      .error_o       (walk_error),
      .written_o     (written),
      .ctx_o         (walk_ctx)
  );

  // DECISION
  hem_status_e                        status_q;
  logic        [    CLASS_W-1:0]      alloc_class_q;
  logic                               alloc_one_q;
  logic                               write_node_q;
  logic                               edit_tree_q;
  logic                               write_root_q;
  logic                               root_valid_q;
  logic                               write_default_q;
  logic                               write_ovf_q;
  logic        [      PTR_W-1:0]      node_ptr_q;  // word of a new leaf
  hem_node_t                          node_q;
  logic        [  OVF_IDX_W-1:0]      ovf_index_q;
  hem_free_t                          free_one_q;
  logic                               delta_q;
  logic                               cpl_taken_q;
  logic        [ MAX_STAGES-1:0]      split_q;  // insert: nodes that split
  logic                               root_split_q;
  logic        [ MAX_STAGES-1:0]      borrow_q;  // delete: levels that borrow
  logic        [ MAX_STAGES-1:0]      merge_q;  // delete: levels that merge
  logic                               shrink_q;
  logic                               joining_q;  // delete that leaves its leaf underfull
  logic        [NUM_CLASSES-1:0][2:0] count_q;
  logic        [NUM_CLASSES-1:0][2:0] shadow_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q         <= S_IDLE;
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
      frames_q        <= '0;
      alloc_class_q   <= '0;
      split_q         <= '0;
      root_split_q    <= 1'b0;
      borrow_q        <= '0;
      merge_q         <= '0;
      shrink_q        <= 1'b0;
      joining_q       <= 1'b0;
    end else begin
      state_q <= state_next;

      if (grant_valid_i && grant_ready_o) begin
        frames_q <= FRAMES_W'(slot_i == '0);
      end else if (state_q != S_IDLE && slot_i == '0 && frames_q != '1) begin
        frames_q <= frames_q + 1'b1;
      end

      case (state_q)
        S_IDLE: begin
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
        end

        S_PREP: begin
          if (bad_q) begin
            status_q <= ST_BAD_CMD;
          end
        end

        S_DECIDE: begin
          // A refusal after the walk of a delete has written is partly applied.
          status_q <= written && decide_status != ST_SUCCESS ? ST_PARTIAL : decide_status;
          alloc_class_q <= decide_class;
          alloc_one_q <= decide_alloc;
          write_node_q <= decide_node;
          edit_tree_q <= decide_edit;
          write_root_q <= decide_root;
          root_valid_q <= decide_root_valid;
          write_default_q <= decide_default;
          write_ovf_q <= decide_ovf;
          // A split delete counts its route in the start pass, ahead of
          // its boundary pass.
          delta_q         <= (delta_q && bound_pass_q && remove_q) ||
              (decide_delta && !walk_first && !two_leaf && !bound_pass_q);
          split_q <= decide_edit && !remove_q ? plan_split : '0;
          root_split_q <= decide_edit && !remove_q && plan_root_split;
          joining_q <= decide_edit && remove_q && merge_read != '0;
        end

        S_JUDGE: begin
          borrow_q <= merge_borrow;
          merge_q  <= merge_merge;
          shrink_q <= merge_shrink;
        end

        S_ADMIT: begin
          if (adm_done_i && !adm_rsp_i.ok) begin
            if (written) begin
              status_q <= ST_PARTIAL;
            end else if (alloc_class_q == CLASS_W'(CLASS_OVF) && !edit_tree_q) begin
              status_q <= ST_OVF_FULL;
            end else begin
              status_q <= adm_rsp_i.status;
            end
            write_node_q <= 1'b0;
            edit_tree_q  <= 1'b0;
            write_root_q <= 1'b0;
            write_ovf_q  <= 1'b0;
            delta_q      <= 1'b0;
          end
        end

        S_WALK: begin
          if (walk_done && walk_error) begin
            status_q <= written ? ST_PARTIAL : ST_ECC_ERROR;
          end else if (walk_done) begin
            status_q <= ST_SUCCESS;
          end
        end

        S_CPL: begin
          if (cpl_ready_i) begin
            cpl_taken_q <= 1'b1;
          end
        end

        default: ;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == S_DECIDE) begin
      node_q     <= new_leaf;
      free_one_q <= '{partition: part_q, class_id: decide_free_class, ptr: decide_free_ptr};
      count_q    <= bound_pass_q ? total_count_q : plan_count;
      shadow_q   <= bound_pass_q ? total_shadow_q : plan_shadow;
      read_ptr_q <= sibling_ptr;
    end
    if (state_q == S_JUDGE) begin
      count_q  <= merge_count;
      shadow_q <= merge_count;
    end
  end

  // The boundary pass is planned for admission and tree full only. A command
  // that needs it is refused before any word is asked for.
  logic unused_plan;
  assign unused_plan = ^plan_bound_split;

  // WORD POPS
  logic                             pop_idle;
  logic                             pop_one_done;
  logic [     PTR_W-1:0]            pop_one_ptr;
  logic [MAX_STAGES-1:0][PTR_W-1:0] left_ptr_q;
  logic [MAX_STAGES-1:0][PTR_W-1:0] right_ptr_q;
  logic [     PTR_W-1:0]            new_root_ptr_q;
  logic [   STAGE_W-1:0]            new_root_stage;
  logic                             decide_pops;

  assign new_root_stage = root[0].stage - 1'b1;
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
      .one_i           (alloc_one_q),
      .split_i         (split_q),
      .borrow_i        (borrow_q),
      .merge_i         (merge_q),
      .root_split_i    (root_split_q),
      .active_i        (state_q == S_POP),
      .family_i        (cmd_q.family),
      .one_class_i     (alloc_class_q),
      .new_root_stage_i(new_root_stage),
      .pop_valid_o     (pop_valid_o),
      .pop_class_o     (pop_class_o),
      .pop_done_i      (pop_done_i),
      .pop_ptr_i       (pop_ptr_i),
      .idle_o          (pop_idle),
      .one_done_o      (pop_one_done),
      .one_ptr_o       (pop_one_ptr),
      .left_ptr_o      (left_ptr_q),
      .right_ptr_o     (right_ptr_q),
      .new_root_ptr_o  (new_root_ptr_q)
  );

  always_ff @(posedge clk) begin
    if (state_q == S_DECIDE) begin
      ovf_index_q <= ovf_rsp_q.index;
    end else if (pop_one_done) begin
      ovf_index_q <= pop_ptr_i[OVF_IDX_W-1:0];
    end
  end

  assign node_ptr_q = pop_one_ptr;
  assign adm_release_o = state_q == S_POP && pop_idle && !(bound_pass_q && !remove_q);

  // SPLIT AND MERGE CASCADE
  // The leaf after its edit is taken whole. A split leaves its halves in
  // the path buffers (left in lane 0's, right in lane 1's) and carries its
  // median up. A merge or borrow rebuilds the underfull node with its
  // sibling, and the parent is rewritten in place or carried up.
  logic                     build_start_q;
  logic                     build_insert_q;
  logic       [STAGE_W-1:0] build_stage_q;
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
      .joining_i         (joining_q),
      .family_i          (cmd_q.family),
      .root_stage_i      (root[0].stage),
      .wide_count_i      (new_count),
      .wide_entries_i    (new_entries),
      .leaf_i            (new_leaf),
      .path_node_i       (path_node[0]),
      .sibling_node_i    (path_node[1]),
      .path_index_i      (path_index[0]),
      .left_ptr_i        (left_ptr_q),
      .right_ptr_i       (right_ptr_q),
      .borrow_i          (borrow_q),
      .merge_i           (merge_q),
      .start_o           (build_start_q),
      .insert_o          (build_insert_q),
      .stage_o           (build_stage_q),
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

  // Lane 0's buffer takes the node kept at this level, or the rewritten
  // parent one level up. Lane 1's takes right halves and sibling reads.
  always_comb begin
    store[0]       = state_q == S_DECIDE && decide_edit &&
        (inner_delete || (bound_inner && bound_shared)) && decide_status == ST_SUCCESS;
    store_stage[0] = state_q == S_DECIDE ? (inner_delete ? inner_stage : bound_stage) :
        build_stage_q;
    store_node[0] = state_q == S_DECIDE ? inner_node : split_fits ? split_whole : split_left;
    store[1] = 1'b0;
    store_stage[1] = build_stage_q;
    store_node[1] = split_right;
    if (build_split && split_done) begin
      store[0] = 1'b1;
      store[1] = !split_fits;
    end
    if (build_join && join_nodes_done) begin
      store[0]      = 1'b1;
      store_node[0] = join_first;
      store[1]      = borrow_q[build_stage_q];
      store_node[1] = join_second;
    end
    if (build_join && join_parent_done && !join_carry && !(merge_q[build_stage_q] && shrink_q &&
                                                           parent_is_root)) begin
      store[0]       = 1'b1;
      store_stage[0] = parent_stage;
      store_node[0]  = join_parent;
    end
    for (int unsigned stage = 0; stage < MAX_STAGES; stage++) begin
      if (sibling_tap[stage]) begin
        store[1]       = 1'b1;
        store_stage[1] = STAGE_W'(stage);
        store_node[1]  = tap_node_i[0][cmd_q.family][stage].node;
      end
    end
  end

  // DEFERRED FREE AND WRITE SET
  logic                       simple_pending_q;
  logic      [MAX_STAGES-1:0] left_pending_q;
  logic      [MAX_STAGES-1:0] right_pending_q;
  logic                       new_root_pending_q;
  logic                       link_pending_q;
  logic                       link_root_q;
  logic      [   STAGE_W-1:0] top_stage_q;
  logic      [   STAGE_W-1:0] root_link_stage_q;
  logic      [     PTR_W-1:0] root_link_ptr_q;
  hem_node_t                  new_root_q;
  logic      [MAX_STAGES-1:0] left_pick_q;
  logic      [MAX_STAGES-1:0] right_pick_q;
  logic                       new_root_pick_q;
  logic                       link_pick_q;
  logic                       inner_pick_q;
  logic                       inner_pending;
  logic                       inner_far_q;
  logic      [   STAGE_W-1:0] inner_stage_q;
  hem_node_t                  inner_write_node;
  logic      [     PTR_W-1:0] inner_write_ptr;
  logic      [MAX_STAGES-1:0] free_split_q;

  hem_write_set u_write_set (
      .clk               (clk),
      .rst_n             (rst_n),
      .idle_i            (state_q == S_IDLE),
      .decide_i          (state_q == S_DECIDE),
      .write_enter_i     (state_next == S_WRITE && state_q != S_WRITE && state_q != S_BUILD),
      .write_i           (state_q == S_WRITE),
      .free_i            (state_q == S_FREE),
      .wave_accept_i     (wave_accept),
      .edit_tree_i       (edit_tree_q),
      .part_i            (part_q),
      .family_i          (cmd_q.family),
      .path_node_i       (path_node[0]),
      .path_ptr_i        (path_ptr),
      .read_ptr_i        (read_ptr_q),
      .decide_edit_i     (decide_edit),
      .decide_status_i   (decide_status),
      .decide_free_i     (decide_free),
      .free_one_i        (free_one_q),
      .inner_delete_i    (inner_delete),
      .inner_stage_i     (inner_stage),
      .bound_inner_i     (bound_inner),
      .bound_shared_i    (bound_shared),
      .bound_stage_i     (bound_stage),
      .inner_node_i      (inner_node),
      .build_split_i     (build_split),
      .build_join_i      (build_join),
      .build_at_root_i   (build_at_root),
      .build_stage_i     (build_stage_q),
      .parent_stage_i    (parent_stage),
      .parent_is_root_i  (parent_is_root),
      .split_done_i      (split_done),
      .split_fits_i      (split_fits),
      .split_median_i    (split_median),
      .join_nodes_done_i (join_nodes_done),
      .join_parent_done_i(join_parent_done),
      .join_carry_i      (join_carry),
      .borrow_i          (borrow_q),
      .merge_i           (merge_q),
      .shrink_i          (shrink_q),
      .left_ptr_i        (left_ptr_q),
      .right_ptr_i       (right_ptr_q),
      .new_root_ptr_i    (new_root_ptr_q),
      .new_root_stage_i  (new_root_stage),
      .left_pick_i       (left_pick_q),
      .right_pick_i      (right_pick_q),
      .new_root_pick_i   (new_root_pick_q),
      .link_pick_i       (link_pick_q),
      .inner_pick_i      (inner_pick_q),
      .simple_pending_o  (simple_pending_q),
      .left_pending_o    (left_pending_q),
      .right_pending_o   (right_pending_q),
      .new_root_pending_o(new_root_pending_q),
      .link_pending_o    (link_pending_q),
      .link_root_o       (link_root_q),
      .top_stage_o       (top_stage_q),
      .root_link_stage_o (root_link_stage_q),
      .root_link_ptr_o   (root_link_ptr_q),
      .new_root_o        (new_root_q),
      .inner_pending_o   (inner_pending),
      .inner_far_o       (inner_far_q),
      .inner_stage_o     (inner_stage_q),
      .inner_write_node_o(inner_write_node),
      .inner_write_ptr_o (inner_write_ptr),
      .free_split_o      (free_split_q),
      .free_valid_o      (free_valid_o),
      .free_ready_i      (free_ready_i),
      .free_o            (free_o)
  );

  // WAVES
  hem_wave_issue #(
      .CFG      (CFG),
      .MAX_WAVES(MAX_WAVES),
      .FLIGHT_W (FLIGHT_W)
  ) u_wave_issue (
      .clk               (clk),
      .rst_n             (rst_n),
      .wave_valid_o      (wave_valid_o),
      .wave_ready_i      (wave_ready_i),
      .wave_accept_i     (wave_accept),
      .wave_o            (wave_o),
      .wave_id_i         (wave_id_i),
      .wave_done_i       (wave_done_i),
      .wave_done_id_i    (wave_done_id_i),
      .flight_o          (flight_q),
      .flight_id_o       (flight_id_q),
      .offer_o           (offer_q),
      .want_offer_o      (want_offer),
      .tree_pending_o    (tree_pending),
      .probe_i           (state_q == S_PROBE),
      .read_i            (state_q == S_READ || decide_view),
      .read_cancel_i     (decide_view && !read_next),
      .write_i           (state_q == S_WRITE),
      .edit_tree_i       (edit_tree_q),
      .simple_pending_i  (simple_pending_q),
      .read_pending_i    (decide_view ? merge_read : read_pending_q),
      .left_pending_i    (left_pending_q),
      .right_pending_i   (right_pending_q),
      .new_root_pending_i(new_root_pending_q),
      .link_pending_i    (link_pending_q),
      .default_i         (default_q),
      .overflow_i        (overflow_q),
      .remove_i          (remove_q),
      .vrf_i             (cmd_q.vrf),
      .family_i          (cmd_q.family),
      .len_i             (bound_pass_q ? '0 : cmd_q.len),
      .next_hop_i        (cmd_q.next_hop),
      .start_i           (key_addr),
      .bound_i           (bound_q),
      .bound_valid_i     (key_bound_valid),
      .ovf_prefix_i      (ovf_prefix_q),
      .write_node_i      (write_node_q),
      .write_root_i      (write_root_q),
      .root_valid_i      (root_valid_q),
      .write_default_i   (write_default_q),
      .write_ovf_i       (write_ovf_q),
      .node_ptr_i        (node_ptr_q),
      .node_i            (node_q),
      .ovf_index_i       (ovf_index_q),
      .read_ptr_i        (decide_view ? sibling_ptr : read_ptr_q),
      .link_root_i       (link_root_q),
      .inner_pending_i   (inner_pending),
      .inner_alone_i     (inner_far_q),
      .inner_stage_i     (inner_stage_q),
      .inner_ptr_i       (inner_write_ptr),
      .inner_node_i      (inner_write_node),
      .left_node_i       (path_node[0]),
      .right_node_i      (path_node[1]),
      .left_ptr_i        (left_ptr_q),
      .right_ptr_i       (right_ptr_q),
      .top_stage_i       (top_stage_q),
      .top_ptr_i         (path_ptr[0][top_stage_q]),
      .new_root_i        (new_root_q),
      .new_root_stage_i  (new_root_stage),
      .new_root_ptr_i    (new_root_ptr_q),
      .root_link_stage_i (root_link_stage_q),
      .root_link_ptr_i   (root_link_ptr_q),
      .read_pick_o       (read_pick_q),
      .left_pick_o       (left_pick_q),
      .right_pick_o      (right_pick_q),
      .new_root_pick_o   (new_root_pick_q),
      .link_pick_o       (link_pick_q),
      .inner_pick_o      (inner_pick_q)
  );

  // CONTROL
  always_comb begin
    state_next = state_q;
    case (state_q)
      S_IDLE:       if (grant_valid_i && grant_ready_o) state_next = S_SETUP;
      S_SETUP:      state_next = S_PREP;
      S_PREP: begin
        if (bad_q) begin
          state_next = S_CPL;
        end else if (resume) begin
          state_next = S_WALK;
        end else begin
          state_next = S_PROBE;
        end
      end
      S_PROBE:      if (wave_accept) state_next = S_PROBE_WAIT;
      S_PROBE_WAIT: if (probe_done) state_next = S_PLAN;
      S_PLAN:       if (plan_ready) state_next = S_DECIDE;
      S_DECIDE: begin
        if (decide_status != ST_SUCCESS) begin
          state_next = adm_held_q ? S_POP : S_CPL;
        end else if (two_leaf || split_start) begin
          state_next = S_PROBE;
        end else if (walk_first) begin
          state_next = S_WALK;
        end else if (adm_held_q) begin
          state_next = S_POP;
        end else if (needs_words) begin
          state_next = S_ADMIT;
        end else if (read_next) begin
          state_next = S_READ;
        end else if (decide_edit) begin
          state_next = S_BUILD;
        end else begin
          state_next = S_WRITE;
        end
      end
      S_READ:       if (read_pending_q == '0 && !offer_q) state_next = S_READ_WAIT;
      S_READ_WAIT:  if (flight_q == '0) state_next = S_JUDGE;
      S_JUDGE:      state_next = S_ADMIT;
      S_ADMIT: begin
        if (adm_done_i) begin
          state_next = adm_rsp_i.ok ? S_POP : S_CPL;
        end
      end
      S_POP: begin
        if (pop_idle) begin
          if (status_q != ST_SUCCESS) begin
            state_next = S_CPL;
          end else begin
            state_next = edit_tree_q ? S_BUILD : S_WRITE;
          end
        end
      end
      S_BUILD:      if (build_done) state_next = S_WRITE;
      S_WRITE: begin
        if (!offer_q && !want_offer && !(edit_tree_q ? tree_pending : simple_pending_q)) begin
          state_next = S_DRAIN;
        end
      end
      S_DRAIN:      if (flight_q == '0) state_next = S_FREE;
      S_FREE: begin
        if (!free_valid_o) begin
          if (pass_more) begin
            state_next = S_PROBE;
          end else begin
            state_next = walk_after_q ? S_WALK : S_CPL;
          end
        end
      end
      S_WALK: begin
        if (walk_done) begin
          if (walk_error) begin
            state_next = S_CPL;
          end else if (!walk_finished) begin
            state_next = S_STEP;
          end else if (walk_phase_q == WALK_DELETE) begin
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
      .slot_i         (slot_i),
      .grant_valid_i  (grant_valid_i),
      .grant_ready_o  (grant_ready_o),
      .idle_i         (state_q == S_IDLE),
      .decide_i       (state_q == S_DECIDE),
      .admit_i        (state_q == S_ADMIT),
      .last_admit_i   (state_last_q == S_ADMIT),
      .walk_i         (state_q == S_WALK),
      .cpl_i          (state_q == S_CPL),
      .last_cpl_i     (state_last_q == S_CPL),
      .step_i         (state_q == S_STEP),
      .part_i         (part_q),
      .vrf_i          (cmd_q.vrf),
      .cookie_i       (cmd_q.cookie),
      .remove_i       (remove_q),
      .status_i       (status_q),
      .frames_i       (frames_q),
      .suspend_i      (suspend_q),
      .walk_ctx_i     (walk_ctx),
      .delta_i        (delta_q),
      .map_faulted_i  (map_faulted_q),
      .decide_status_i(decide_status),
      .written_i      (written),
      .walk_launch_i  (walk_launch),
      .walk_done_i    (walk_done),
      .walk_error_i   (walk_error),
      .probe_accept_i (probe_accept),
      .wave_valid_i   (wave_valid_o),
      .wave_ready_i   (wave_ready_i),
      .edit_tree_i    (edit_tree_q),
      .alloc_class_i  (alloc_class_q),
      .count_i        (count_q),
      .shadow_i       (shadow_q),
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

  // Kept for the assertions below only.
  logic unused_assertion_state;
  assign unused_assertion_state = ^{
    plan_valid,
    cpl_taken_q,
    walk_busy,
    build_start_q,
    build_insert_q,
    free_split_q
  };

  // ASSERTIONS
  // Lint reads the reset in disable iff as a synchronous use of rst_n.
  // verilator lint_off SYNCASYNCNET
`ifndef SYNTHESIS
  // The checks read only the fields they judge.
  /* verilator lint_off UNUSEDSIGNAL */
  // A non-root node written by a tree wave holds at least the minimum fill.
  function automatic bit fill_ok(hem_wave_t wave, logic [STAGE_W-1:0] root_stage, logic new_root);
    for (int unsigned a = 0; a < WAVE_WRITES; a++) begin
      if (wave.ops[a].valid && wave.ops[a].target == TGT_NODE &&
          wave.ops[a].stage != (new_root ? root_stage - 1'b1 : root_stage) &&
          32'(wave.ops[a].node.count) < min_entries(
              CFG, wave.ops[a].family
          )) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Words the command hands to deferred free, written by one of its waves.
  function automatic bit writes_freed(hem_wave_t wave, logic [MAX_STAGES-1:0] freed,
                                      logic [MAX_STAGES-1:0][PTR_W-1:0] ptr);
    for (int unsigned a = 0; a < WAVE_WRITES; a++) begin
      if (wave.ops[a].valid && wave.ops[a].target == TGT_NODE &&
          freed[wave.ops[a].stage] && wave.ops[a].addr == ptr[wave.ops[a].stage]) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  assert property (@(posedge clk) disable iff (!rst_n) step_valid_o |-> cpl_taken_q == step_o.finished)
  else $error("hem_tree_engine: step and completion disagree");

  assert property (@(posedge clk) disable iff (!rst_n) walk_valid_o |-> flight_q == '0 && !offer_q)
  else $error("hem_tree_engine: walk offered with waves of the engine in flight");

  assert property (@(posedge clk) disable iff (!rst_n) wave_valid_o |-> !walk_busy)
  else $error("hem_tree_engine: wave offered while a walk runs");

  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == S_WALK && walk_done && !walk_error |-> walk_finished || !cpl_taken_q)
  else $error("hem_tree_engine: walk after the completion");

  assert property (@(posedge clk) disable iff (!rst_n)
      wave_valid_o && state_q == S_WRITE && edit_tree_q |-> fill_ok(
      wave_o, root[0].stage, root_split_q
  ))
  else $error("hem_tree_engine: non-root node written below the minimum fill");

  // Split words are popped fresh, so no wave of the command writes a word it
  // is about to free, and none is offered once frees are handed over.
  assert property (@(posedge clk) disable iff (!rst_n)
      wave_valid_o && state_q == S_WRITE |-> !writes_freed(
      wave_o, free_split_q, path_ptr[0]
  ))
  else $error("hem_tree_engine: wave writes a word that goes to deferred free");

  assert property (@(posedge clk) disable iff (!rst_n) free_valid_o |-> flight_q == '0 && !offer_q)
  else $error("hem_tree_engine: word freed while a wave of the command may still write");

  assert property (@(posedge clk) disable iff (!rst_n) cpl_valid_o |-> flight_q == '0)
  else $error("hem_tree_engine: completion before the last wave is done");

  assert property (@(posedge clk) disable iff (!rst_n)
      part_query_o.valid && !part_answer_i.valid |=> part_query_o.valid && $stable(
      part_query_o
  ))
  else $error("hem_tree_engine: partition query dropped");

  // The cascade splits exactly the nodes that admission paid for.
  assert property (@(posedge clk) disable iff (!rst_n)
      build_split && split_done |-> split_fits == !split_q[build_stage_q])
  else $error("hem_tree_engine: split at stage %0d not in the plan", build_stage_q);

  assert property (@(posedge clk) disable iff (!rst_n)
      build_done && build_split |-> (build_at_root && !split_fits) == root_split_q)
  else $error("hem_tree_engine: root split not in the plan");

  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == S_BUILD && build_start_q && build_insert_q |-> 32'(build_stage_q) < LEAF_STAGE
      && path_seen[0][build_stage_q] && build_stage_q >= root[0].stage)
  else $error("hem_tree_engine: cascade left the captured path");

  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == S_DECIDE && decide_status == ST_SUCCESS && decide_edit && root_split_q == 1'b0
      && plan_root_split |-> 32'(root[0].stage) > first_stage(
      CFG, cmd_q.family
  ))
  else $error("hem_tree_engine: root split planned at the top level");

  assert property (@(posedge clk) disable iff (!rst_n)
      build_join && build_start_q |-> (borrow_q[build_stage_q] || merge_q[build_stage_q])
      && build_stage_q > root[0].stage)
  else $error("hem_tree_engine: merge cascade at stage %0d not in the plan", build_stage_q);

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(sibling_tap))
  else $error("hem_tree_engine: two sibling taps in a cycle");

  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == S_JUDGE |-> read_pending_q == '0 && flight_q == '0)
  else $error("hem_tree_engine: merge judged before its siblings were read");

  assert property (@(posedge clk) disable iff (!rst_n) state_q == S_DECIDE |-> plan_valid)
  else $error("hem_tree_engine: decision without its plan");

  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == S_DECIDE && kind == KIND_TREE && map_ok_q && !map_faulted_q && root[0].valid &&
      !rsp[0].error && !rsp[1].error
      |-> path_seen[0][LEAF_STAGE] && path_seen[1][LEAF_STAGE])
  else $error("hem_tree_engine: probe of a valid root returned no leaf");

  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == S_DECIDE && map_ok_q |->
      (kind != KIND_DEFAULT || default_seen[0]) && (kind != KIND_OVF || ovf_seen_q))
  else $error("hem_tree_engine: probe wave ended without its answer");

  // A read wave offered in the plan's last cycle stays offered, so the
  // decision must go on to the reads.
  assert property (@(posedge clk) disable iff (!rst_n)
      plan_start && read_next |=> state_q == S_DECIDE && read_next)
  else $error("hem_tree_engine: sibling reads offered ahead of a decision without them");
`endif
  // verilator lint_on SYNCASYNCNET

endmodule
