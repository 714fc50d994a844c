// Probe wave of the tree engine, the two captured paths and the stores into their buffers.
module hem_probe_path
  import hem_pkg::*;
#(
    parameter hem_cfg_t CFG = HEM_CFG_FULL,
    parameter type probe_rsp_t = hem_probe_rsp_t,
    parameter type ovf_rsp_t = hem_ovf_probe_rsp_t
) (
    input logic clk,
    input logic rst_n,
    input logic idle_i,  // engine in its idle state
    input logic probe_i,  // engine in its probe state
    input logic plan_i,  // engine in its plan state
    input logic wave_accept_i,
    input logic [WAVE_ID_W-1:0] wave_id_i,
    input logic wave_done_i,
    input logic [WAVE_ID_W-1:0] wave_done_id_i,
    input logic tree_i,  // tree command
    input logic remove_i,
    input logic default_i,  // default route command
    input logic family_i,
    input logic [VRF_W-1:0] vrf_i,
    input logic [ADDR_W-1:0] key_addr_i,  // the pass's entry
    input logic [CODE_W-1:0] key_len_i,
    input logic key_bound_valid_i,
    input logic [ADDR_W-1:0] bound_i,  // e+1
    input logic [LEN_W-1:0] len_i,  // prefix length the probe carries
    input hem_tap_root_t [1:0] tap_root_i,
    input hem_tap_default_t [1:0] tap_default_i,
    input hem_tap_node_t [1:0][1:0][MAX_STAGES-1:0] tap_node_i,
    input probe_rsp_t [1:0] probe_rsp_i,
    input ovf_rsp_t ovf_probe_rsp_i,
    // values of the leaf edit at s and e+1
    input logic edit_longer_found_i,
    input hem_value_t edit_longer_value_i,
    input hem_value_t edit_longer_under_i,
    input logic edit_bound_addr_found_i,
    input hem_value_t edit_bound_value_i,
    input logic edit_found_i,  // {s, L} in lane 0's leaf
    input logic edit_bound_found_i,  // {e+1, 0} in lane 0's leaf
    input logic reprobe_i,  // the plan sends the pass's probe again, lane 1 on e+1
    // stores of the decision
    input logic decide_i,  // engine in its decide state
    input logic decide_store_i,
    input logic [STAGE_W-1:0] decide_stage_i,
    input hem_node_t decide_node_i,
    // stores of the cascade
    input logic [STAGE_W-1:0] build_stage_i,
    input logic build_split_i,
    input logic build_join_i,
    input logic [STAGE_W-1:0] parent_stage_i,
    input logic parent_is_root_i,
    input logic split_done_i,
    input logic split_fits_i,
    input hem_node_t split_whole_i,
    input hem_node_t split_left_i,
    input hem_node_t split_right_i,
    input logic join_nodes_done_i,
    input logic join_parent_done_i,
    input hem_node_t join_first_i,
    input hem_node_t join_second_i,
    input hem_node_t join_parent_i,
    input logic join_carry_i,
    input logic [MAX_STAGES-1:0] borrow_i,
    input logic [MAX_STAGES-1:0] merge_i,
    input logic shrink_i,
    // stores of the sibling reads
    input logic [MAX_STAGES-1:0] sibling_tap_i,
    output logic probe_accept_o,
    output logic probe_done_o,
    output logic retry_o,  // with the done, the pass probes again
    output logic [ADDR_W-1:0] probe_start_o,  // fields of the next probe wave
    output logic probe_bound_valid_o,
    output logic [LEN_W-1:0] probe_len_o,
    output logic probe_sibling_o,  // lane 1 of the next probe wave fetches the leaf's sibling
    output logic sibling_held_o,  // lane 1's buffer holds a sibling probe's path
    output logic reprobe_o,  // the boundary lies where the sibling probe cannot tell
    output logic default_error_o,  // default word uncorrectable in both copies
    output logic read_error_o,  // a sibling read uncorrectable in both copies
    output hem_ecc_event_t [1:0] ecc_event_o,  // per copy
    output logic edit_clear_o,  // the leaf edit starts over
    output logic root_seen_o,  // lane 0
    output logic root_valid_o,
    output logic [STAGE_W-1:0] root_stage_o,
    output logic default_seen_o,
    output logic default_valid_o,
    output logic [1:0][MAX_STAGES-1:0] path_seen_o,
    output hem_node_t [1:0][MAX_STAGES-1:0] path_node_o,
    output logic [1:0][MAX_STAGES-1:0][PTR_W-1:0] path_ptr_o,
    output logic [1:0][MAX_STAGES-1:0][COUNT_W:0] path_index_o,
    output logic [1:0][MAX_STAGES-1:0] path_match_o,
    output logic [1:0] path_busy_o,
    output logic inner_touch_o,  // lane 0
    output logic inner_match_o,
    output logic inner_other_o,
    output logic [1:0] rsp_seen_o,
    output probe_rsp_t [1:0] rsp_o,
    output logic ovf_seen_o,
    output logic ovf_hit_o,
    output logic [OVF_IDX_W-1:0] ovf_index_o,
    output logic leaf_shared_o,  // both lanes reach one leaf
    output logic [1:0] judge_leaf_seen_o,  // leaves as the outcome judges them
    output logic [1:0][PTR_W-1:0] judge_leaf_ptr_o,
    output logic edit_start_o,
    output hem_node_t edit_held_o,
    output logic edit_started_o,
    output logic longer_found_o,  // value at s
    output hem_value_t longer_value_o,
    output hem_value_t longer_under_o,
    output logic bound_addr_found_o,  // value at e+1
    output hem_value_t bound_addr_value_o
);

  localparam int unsigned LEAF_STAGE = CFG.stages - 1;

  // PROBE WAVE
  logic                 probe_accept;
  logic                 probe_live_q;
  logic                 probe_done;
  logic [WAVE_ID_W-1:0] probe_id_q;

  assign probe_accept = wave_accept_i && probe_i;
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

  assign probe_accept_o = probe_accept;
  assign probe_done_o   = probe_done;

  // SIBLING PROBE
  // A delete's probe sends lane 1 down the same key to fetch the leaf's
  // sibling, except in a retry around an uncorrectable word, which needs
  // both copies, and in a probe sent again because the boundary was not
  // found. The sibling wave is the one in flight when it is not a retry.
  logic retry_next_q;  // the next probe wave is a retry
  logic retry_live_q;  // the wave in flight or last done was a retry
  logic plain_next_q;  // the next probe wave carries the boundary on lane 1
  logic sibling_held_q;  // lane 1's capture holds a sibling probe
  logic probe_sibling;
  logic sibling_wave;

  assign probe_sibling = tree_i && remove_i && !retry_next_q && !plain_next_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retry_next_q   <= 1'b0;
      retry_live_q   <= 1'b0;
      plain_next_q   <= 1'b0;
      sibling_held_q <= 1'b0;
    end else if (idle_i) begin
      retry_next_q   <= 1'b0;
      retry_live_q   <= 1'b0;
      plain_next_q   <= 1'b0;
      sibling_held_q <= 1'b0;
    end else if (probe_accept) begin
      retry_next_q <= 1'b0;
      retry_live_q <= retry_next_q;
      plain_next_q <= 1'b0;
      if (!retry_next_q) begin
        sibling_held_q <= probe_sibling;
      end
    end else begin
      if (probe_done) begin
        retry_next_q <= retry_o;
      end
      if (reprobe_i) begin
        plain_next_q <= 1'b1;
      end
    end
  end

  assign sibling_wave    = probe_live_q && sibling_held_q && !retry_live_q;
  assign probe_sibling_o = probe_sibling;
  assign sibling_held_o  = sibling_held_q;

  // READ CHECKS
  logic             [           1:0]                      capture_clear;
  logic             [           1:0]                      capture_enable;
  hem_tap_root_t    [           1:0]                      capture_root;
  hem_tap_default_t [           1:0]                      capture_default;
  hem_tap_node_t    [           1:0][1:0][MAX_STAGES-1:0] capture_node;
  probe_rsp_t       [           1:0]                      capture_rsp;
  hem_node_t        [MAX_STAGES-1:0]                      read_node;

  // Lane 1 of a sibling wave is kept from the retry logic, so that a word it
  // reads uncorrectable counts as a missing sibling and is read again from
  // both copies instead.
  hem_tap_root_t    [           1:0]                      check_root;
  hem_tap_node_t    [           1:0][1:0][MAX_STAGES-1:0] check_node;
  probe_rsp_t       [           1:0]                      check_rsp;
  logic                                                   check_bound_valid;
  hem_tap_root_t    [           1:0]                      checked_root;
  hem_tap_node_t    [           1:0][1:0][MAX_STAGES-1:0] checked_node;
  probe_rsp_t       [           1:0]                      checked_rsp;

  always_comb begin
    check_root = tap_root_i;
    check_node = tap_node_i;
    check_rsp  = probe_rsp_i;
    if (sibling_wave) begin
      check_root[1].valid = 1'b0;
      check_rsp[1].valid  = 1'b0;
      for (int unsigned family = 0; family < 2; family++) begin
        for (int unsigned stage = 0; stage < MAX_STAGES; stage++) begin
          check_node[1][family][stage].valid = 1'b0;
        end
      end
    end
  end

  hem_maint_ecc #(
      .CFG        (CFG),
      .probe_rsp_t(probe_rsp_t)
  ) u_maint_ecc (
      .clk                (clk),
      .rst_n              (rst_n),
      .idle_i             (idle_i),
      .family_i           (family_i),
      .vrf_i              (vrf_i),
      .tree_i             (tree_i),
      .default_i          (default_i),
      .accept_i           (probe_accept),
      .live_i             (probe_live_q),
      .wave_i             (probe_id_q),
      .done_i             (probe_done),
      .start_i            (key_addr_i),
      .bound_i            (bound_i),
      .bound_valid_i      (key_bound_valid_i),
      .len_i              (len_i),
      .probe_start_o      (probe_start_o),
      .probe_bound_valid_o(check_bound_valid),
      .probe_len_o        (probe_len_o),
      .retry_o            (retry_o),
      .tap_root_i         (check_root),
      .tap_default_i      (tap_default_i),
      .tap_node_i         (check_node),
      .probe_rsp_i        (check_rsp),
      .capture_clear_o    (capture_clear),
      .capture_enable_o   (capture_enable),
      .capture_root_o     (checked_root),
      .capture_default_o  (capture_default),
      .capture_node_o     (checked_node),
      .capture_rsp_o      (checked_rsp),
      .default_error_o    (default_error_o),
      .read_tap_i         (sibling_tap_i),
      .read_node_o        (read_node),
      .read_error_o       (read_error_o),
      .event_o            (ecc_event_o)
  );

  assign edit_clear_o = capture_clear[0];

  // Lane 1 of a sibling wave goes to its capture as read, which drops the
  // words that are uncorrectable. Lane 1 of the wave carries lane 0's key.
  assign probe_bound_valid_o = check_bound_valid && !probe_sibling;

  always_comb begin
    capture_root = checked_root;
    capture_node = checked_node;
    capture_rsp  = checked_rsp;
    if (sibling_wave) begin
      capture_root[1] = tap_root_i[1];
      capture_node[1] = tap_node_i[1];
      capture_rsp[1]  = probe_rsp_i[1];
    end
  end

  // PATH CAPTURE
  // Lane 0 follows {s, L} and lane 1 the boundary {e+1, 0}. Taps of the
  // wave's last cycle are still taken, since its done may coincide with the
  // last tap. Lane 1's capture ranks the boundary also when lane 1 fetched
  // the sibling, so that it finds a boundary held on lane 0's path.
  logic         [1:0]                            root_seen;
  hem_root_t    [1:0]                            root;
  logic         [1:0]                            default_seen;
  hem_default_t [1:0]                            dflt;
  logic         [1:0]                            leaf_tap;
  logic         [1:0][MAX_STAGES-1:0]            path_seen;
  hem_node_t    [1:0][MAX_STAGES-1:0]            path_node;
  logic         [1:0][MAX_STAGES-1:0][PTR_W-1:0] path_ptr;
  logic         [1:0][MAX_STAGES-1:0][COUNT_W:0] path_index;
  logic         [1:0][MAX_STAGES-1:0]            path_match;
  logic         [1:0]                            rsp_seen;
  probe_rsp_t   [1:0]                            rsp;
  logic         [1:0]                            inner_touch;
  logic         [1:0]                            inner_match;
  logic         [1:0]                            inner_other;
  logic         [1:0][    ADDR_W-1:0]            probe_key;
  logic         [1:0][    CODE_W-1:0]            probe_code;
  logic         [1:0]                            store;
  logic         [1:0][   STAGE_W-1:0]            store_stage;
  hem_node_t    [1:0]                            store_node;
  logic         [1:0]                            inner_longer;
  hem_value_t   [1:0]                            inner_longer_value;
  hem_value_t   [1:0]                            inner_longer_under;
  logic         [1:0]                            inner_bound_addr;
  hem_value_t   [1:0]                            inner_bound_value;

  assign probe_key[0]  = key_addr_i;
  assign probe_code[0] = key_len_i;
  assign probe_key[1]  = key_bound_valid_i ? bound_i : key_addr_i;
  assign probe_code[1] = key_bound_valid_i ? '0 : key_len_i;

  // Lane 1 serves the plan and the boundary value only.
  logic unused_lane1;
  assign unused_lane1 = ^{root_seen[1], root[1], root[0].ptr, default_seen[1], dflt, leaf_tap[1],
                          inner_touch[1], inner_match[1], inner_other[1],
                          inner_longer[1], inner_longer_value[1], inner_longer_under[1],
                          inner_bound_addr[0], inner_bound_value[0]};

  for (genvar lane = 0; lane < 2; lane++) begin : g_capture
    hem_path_capture #(
        .CFG         (CFG),
        .RANGE_CHECKS(lane == 0)
    ) u_capture (
        .clk            (clk),
        .rst_n          (rst_n),
        .clear_i        (capture_clear[lane]),
        .enable_i       (capture_enable[lane]),
        .wave_i         (probe_id_q),
        .family_i       (family_i),
        .key_i          (probe_key[lane]),
        .code_i         (probe_code[lane]),
        .start_addr_i   (key_addr_i),
        .bound_addr_i   (bound_i),
        .bound_valid_i  (key_bound_valid_i),
        .len_i          (key_len_i),
        .tap_root_i     (capture_root[lane]),
        .tap_default_i  (capture_default[lane]),
        .tap_node_i     (capture_node[lane]),
        .probe_rsp_i    (capture_rsp[lane]),
        .store_i        (store[lane]),
        .store_stage_i  (store_stage[lane]),
        .store_node_i   (store_node[lane]),
        .root_seen_o    (root_seen[lane]),
        .root_o         (root[lane]),
        .default_seen_o (default_seen[lane]),
        .default_o      (dflt[lane]),
        .leaf_tap_o     (leaf_tap[lane]),
        .seen_o         (path_seen[lane]),
        .node_o         (path_node[lane]),
        .ptr_o          (path_ptr[lane]),
        .index_o        (path_index[lane]),
        .match_o        (path_match[lane]),
        .busy_o         (path_busy_o[lane]),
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

  assign root_seen_o = root_seen[0];
  assign root_valid_o = root[0].valid;
  assign root_stage_o = root[0].stage;
  assign default_seen_o = default_seen[0];
  assign default_valid_o = dflt[0].valid;
  assign path_seen_o = path_seen;
  assign path_node_o = path_node;
  assign path_ptr_o = path_ptr;
  assign path_index_o = path_index;
  assign inner_touch_o = inner_touch[0];
  assign inner_match_o = inner_match[0];
  assign inner_other_o = inner_other[0];

  assign path_match_o = path_match;

  // BOUNDARY AFTER A SIBLING PROBE
  // The boundary of a route that exists is in lane 0's leaf exactly when a
  // probe of it would end in that leaf, so the leaf counts as shared then.
  // Found on lane 0's path above the leaf, it is the internal boundary that
  // lane 1 would have found. Found in the sibling, it is in another leaf.
  // Anywhere else the probe goes again with lane 1 on the boundary.
  logic bound_on_path;
  logic bound_in_sibling;
  logic sibling_shared;

  always_comb begin
    bound_on_path = 1'b0;
    for (int unsigned stage = 0; stage < LEAF_STAGE; stage++) begin
      if (path_seen[1][stage] && path_match[1][stage]) begin
        bound_on_path = 1'b1;
      end
    end
  end

  assign bound_in_sibling = path_seen[1][LEAF_STAGE] && path_match[1][LEAF_STAGE];
  assign sibling_shared = path_seen[0][LEAF_STAGE] && (!key_bound_valid_i || edit_bound_found_i);
  assign reprobe_o = sibling_held_q && key_bound_valid_i && (edit_found_i || inner_match[0]) &&
      !edit_bound_found_i && !bound_on_path && !bound_in_sibling && !rsp[0].error;

  assign leaf_shared_o = sibling_held_q ? sibling_shared : path_seen[0][LEAF_STAGE] &&
      path_seen[1][LEAF_STAGE] && path_ptr[0][LEAF_STAGE] == path_ptr[1][LEAF_STAGE];
  assign judge_leaf_seen_o = {sibling_held_q ? sibling_shared : path_seen[1][LEAF_STAGE],
                              path_seen[0][LEAF_STAGE]};
  assign judge_leaf_ptr_o = {sibling_held_q ? path_ptr[0][LEAF_STAGE] : path_ptr[1][LEAF_STAGE],
                             path_ptr[0][LEAF_STAGE]};

  // Lane 1 of a sibling probe has no answer, so lane 0's stands for both.
  assign rsp_seen_o = {sibling_held_q ? rsp_seen[0] : rsp_seen[1], rsp_seen[0]};
  assign rsp_o      = {sibling_held_q ? rsp[0] : rsp[1], rsp[0]};

  // OVERFLOW PROBE
  logic     ovf_seen_q;
  ovf_rsp_t ovf_rsp_q;
  logic     ovf_hit;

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

  assign ovf_seen_o  = ovf_seen_q;
  assign ovf_hit_o   = ovf_rsp_q.hit;
  assign ovf_index_o = ovf_rsp_q.index;

  // The entry is rewritten from the command, so only hit and index are kept.
  logic unused_ovf;
  assign unused_ovf = ^{ovf_rsp_q.valid, ovf_rsp_q.wave, ovf_rsp_q.entry};

  // LEAF EDIT START
  // The edit starts in the cycle of lane 0's leaf tap, so that it is done
  // by the slot that follows the probe wave. An empty tree edits an empty
  // leaf once the wave is done.
  logic edit_start;
  logic edit_started_q;

  assign edit_start = tree_i && !edit_started_q &&
      (leaf_tap[0] || (plan_i && !path_seen[0][LEAF_STAGE]));
  assign edit_held_o = path_seen[0][LEAF_STAGE] ? path_node[0][LEAF_STAGE] : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      edit_started_q <= 1'b0;
    end else if (capture_clear[0]) begin
      edit_started_q <= 1'b0;
    end else if (edit_start) begin
      edit_started_q <= 1'b1;
    end
  end

  assign edit_start_o = edit_start;
  assign edit_started_o = edit_started_q;

  // VALUES AT s AND e+1
  // A new entry takes the value at its address, from the leaf or else from
  // an internal entry that shares the address.
  assign longer_found_o = edit_longer_found_i || inner_longer[0];
  assign longer_value_o = edit_longer_found_i ? edit_longer_value_i : inner_longer_value[0];
  assign longer_under_o = edit_longer_found_i ? edit_longer_under_i : inner_longer_under[0];
  assign bound_addr_found_o = edit_bound_addr_found_i || inner_bound_addr[1];
  assign bound_addr_value_o = edit_bound_addr_found_i ? edit_bound_value_i : inner_bound_value[1];

  // BUFFER STORES
  // Lane 0's buffer takes the node kept at this level, or the rewritten
  // parent one level up. Lane 1's takes right halves and sibling reads.
  always_comb begin
    store[0]       = decide_store_i;
    store_stage[0] = decide_i ? decide_stage_i : build_stage_i;
    store_node[0]  = decide_i ? decide_node_i : split_fits_i ? split_whole_i : split_left_i;
    store[1]       = 1'b0;
    store_stage[1] = build_stage_i;
    store_node[1]  = split_right_i;
    if (build_split_i && split_done_i) begin
      store[0] = 1'b1;
      store[1] = !split_fits_i;
    end
    if (build_join_i && join_nodes_done_i) begin
      store[0]      = 1'b1;
      store_node[0] = join_first_i;
      store[1]      = borrow_i[build_stage_i];
      store_node[1] = join_second_i;
    end
    if (build_join_i && join_parent_done_i && !join_carry_i &&
        !(merge_i[build_stage_i] && shrink_i && parent_is_root_i)) begin
      store[0]       = 1'b1;
      store_stage[0] = parent_stage_i;
      store_node[0]  = join_parent_i;
    end
    for (int unsigned stage = 0; stage < MAX_STAGES; stage++) begin
      if (sibling_tap_i[stage]) begin
        store[1]       = 1'b1;
        store_stage[1] = STAGE_W'(stage);
        store_node[1]  = read_node[stage];
      end
    end
  end

  // ASSERTIONS
  // Lint reads the reset in disable iff as a synchronous use of rst_n.
  // verilator lint_off SYNCASYNCNET
`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) probe_accept |-> !probe_live_q)
  else $error("hem_probe_path: probe taken while the last one is live");

  assert property (@(posedge clk) disable iff (!rst_n) store != '0 |-> !probe_live_q)
  else $error("hem_probe_path: path buffer stored while a probe fills it");

  assert property (@(posedge clk) disable iff (!rst_n) decide_store_i |-> decide_i)
  else $error("hem_probe_path: decision store outside the decision");
`endif
  // verilator lint_on SYNCASYNCNET

endmodule
