// Tree update engine: probes, admission, node edits and completions.
module hem_tree_engine
  import hem_pkg::*;
#(
    parameter hem_cfg_t CFG = HEM_CFG_FULL,
    localparam int unsigned SLOT_W = $clog2(CFG.frame_len)
) (
    input  logic                                                  clk,
    input  logic                                                  rst_n,
    input  logic               [ SLOT_W-1:0]                      slot_i,
    input  logic                                                  grant_valid_i,
    output logic                                                  grant_ready_o,
    input  hem_grant_t                                            grant_i,
    output logic                                                  step_valid_o,
    output hem_step_t                                             step_o,
    output logic                                                  cpl_valid_o,
    input  logic                                                  cpl_ready_i,
    output hem_cpl_req_t                                          cpl_o,
    output hem_map_req_t                                          part_query_o,
    input  hem_map_rsp_t                                          part_answer_i,
    output hem_route_delta_t                                      route_delta_o,
    output hem_vrf_use_t                                          engine_vrf_o,
    output logic                                                  adm_valid_o,
    output hem_adm_req_t                                          adm_o,
    input  logic                                                  adm_done_i,
    input  hem_adm_rsp_t                                          adm_rsp_i,
    output logic                                                  adm_release_o,
    output logic                                                  pop_valid_o,
    output logic               [CLASS_W-1:0]                      pop_class_o,
    input  logic                                                  pop_done_i,
    input  logic               [  PTR_W-1:0]                      pop_ptr_i,
    output logic                                                  free_valid_o,
    output hem_free_t                                             free_o,
    output logic                                                  wave_valid_o,
    input  logic                                                  wave_ready_i,
    output hem_wave_t                                             wave_o,
    input  logic                                                  wave_done_i,
    input  hem_tap_root_t      [        1:0]                      tap_root_i,
    input  hem_tap_default_t   [        1:0]                      tap_default_i,
    input  hem_tap_node_t      [        1:0][1:0][MAX_STAGES-1:0] tap_node_i,
    input  hem_probe_rsp_t     [        1:0]                      probe_rsp_i,
    input  hem_ovf_probe_rsp_t                                    ovf_probe_rsp_i
);

  typedef enum logic [3:0] {
    S_IDLE       = 4'd0,
    S_SETUP      = 4'd1,
    S_PREP       = 4'd2,
    S_PROBE      = 4'd3,
    S_PROBE_WAIT = 4'd4,
    S_DECIDE     = 4'd5,
    S_ADMIT      = 4'd6,
    S_POP        = 4'd7,
    S_WRITE      = 4'd8,
    S_WRITE_WAIT = 4'd9,
    S_CPL        = 4'd10,
    S_STEP       = 4'd11
  } state_e;

  typedef enum logic [1:0] {
    KIND_TREE    = 2'd0,
    KIND_DEFAULT = 2'd1,
    KIND_OVF     = 2'd2
  } kind_e;

  state_e                state_q;
  state_e                state_next;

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

  // Every command of this release finishes in one step, so no context resumes.
  logic unused_cmd;
  assign unused_cmd = ^{grant_i.ctx, cmd_q.rsvd0, cmd_q.rsvd1, cmd_q.rsvd2};

  // COMMAND CHECKS AND RANGE
  logic               bad_q;
  logic               default_q;
  logic               overflow_q;
  kind_e              kind;
  logic  [ADDR_W-1:0] start_q;
  logic  [ADDR_W-1:0] bound_q;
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

  // PARTITION QUERY
  logic query_pending_q;
  logic map_done_q;
  logic map_ok_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      query_pending_q <= 1'b0;
      map_done_q      <= 1'b0;
      map_ok_q        <= 1'b0;
    end else if (state_q == S_PREP) begin
      query_pending_q <= !bad_q;
      map_done_q      <= 1'b0;
      map_ok_q        <= 1'b0;
    end else if (query_pending_q && part_answer_i.valid) begin
      query_pending_q <= 1'b0;
      map_done_q      <= 1'b1;
      map_ok_q        <= part_answer_i.ok && part_answer_i.partition == part_q;
    end
  end

  assign part_query_o = '{valid: query_pending_q, vrf: cmd_q.vrf, partition: '0};

  // WAVE HANDSHAKE
  logic wave_accept;
  logic probe_accept;
  logic probe_live_q;
  logic wave_busy_q;

  assign wave_accept  = wave_valid_o && wave_ready_i;
  assign probe_accept = wave_accept && state_q == S_PROBE;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      probe_live_q <= 1'b0;
      wave_busy_q  <= 1'b0;
    end else begin
      if (probe_accept) begin
        probe_live_q <= 1'b1;
      end else if (wave_done_i) begin
        probe_live_q <= 1'b0;
      end
      if (wave_accept) begin
        wave_busy_q <= 1'b1;
      end else if (wave_done_i) begin
        wave_busy_q <= 1'b0;
      end
    end
  end

  // PATH CAPTURE
  // Taps of the wave's last cycle are still taken, since wave_done_i may
  // coincide with the last tap.
  logic                            capture_enable;
  logic           [1:0]            root_seen;
  hem_root_t      [1:0]            root;
  logic           [1:0]            default_seen;
  hem_default_t   [1:0]            dflt;
  logic           [1:0]            leaf_seen;
  logic           [1:0]            leaf_tap;
  hem_node_t      [1:0]            leaf_tap_node;
  logic           [1:0][PTR_W-1:0] leaf_ptr;
  hem_node_t      [1:0]            leaf;
  logic           [1:0]            inner_busy;
  logic           [1:0]            inner_touch;
  logic           [1:0]            inner_match;
  logic           [1:0]            rsp_seen;
  hem_probe_rsp_t [1:0]            rsp;

  assign capture_enable = probe_live_q;

  // Lane 1 only confirms the leaf and returns the predecessor of e+1.
  logic unused_lane1;
  assign unused_lane1 = ^{root_seen[1], root[1], default_seen[1], dflt[1], leaf_tap[1],
                          leaf_tap_node[1], leaf[1], inner_busy[1], inner_touch[1], inner_match[1]};

  for (genvar lane = 0; lane < 2; lane++) begin : g_capture
    hem_path_capture #(
        .CFG       (CFG),
        .KEEP_NODES(lane == 0)
    ) u_capture (
        .clk            (clk),
        .rst_n          (rst_n),
        .clear_i        (probe_accept),
        .enable_i       (capture_enable),
        .family_i       (cmd_q.family),
        .start_addr_i   (start_q),
        .bound_addr_i   (bound_q),
        .bound_valid_i  (bound_valid_q),
        .len_i          (len_q),
        .tap_root_i     (tap_root_i[lane]),
        .tap_default_i  (tap_default_i[lane]),
        .tap_node_i     (tap_node_i[lane]),
        .probe_rsp_i    (probe_rsp_i[lane]),
        .root_seen_o    (root_seen[lane]),
        .root_o         (root[lane]),
        .default_seen_o (default_seen[lane]),
        .default_o      (dflt[lane]),
        .leaf_seen_o    (leaf_seen[lane]),
        .leaf_tap_o     (leaf_tap[lane]),
        .leaf_tap_node_o(leaf_tap_node[lane]),
        .leaf_ptr_o     (leaf_ptr[lane]),
        .leaf_o         (leaf[lane]),
        .inner_busy_o   (inner_busy[lane]),
        .inner_touch_o  (inner_touch[lane]),
        .inner_match_o  (inner_match[lane]),
        .rsp_seen_o     (rsp_seen[lane]),
        .rsp_o          (rsp[lane])
    );
  end

  logic               ovf_seen_q;
  hem_ovf_probe_rsp_t ovf_rsp_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ovf_seen_q <= 1'b0;
    end else if (probe_accept) begin
      ovf_seen_q <= 1'b0;
    end else if (capture_enable && ovf_probe_rsp_i.valid) begin
      ovf_seen_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (capture_enable && ovf_probe_rsp_i.valid) begin
      ovf_rsp_q <= ovf_probe_rsp_i;
    end
  end

  // The entry is rewritten from the command, so only hit and index are kept.
  logic unused_ovf;
  assign unused_ovf = ^{ovf_rsp_q.valid, ovf_rsp_q.wave, ovf_rsp_q.entry};

  // LEAF EDIT
  // The edit starts in the cycle of lane 0's leaf tap, so that it is done
  // by the slot that follows the probe wave. An empty tree edits an empty
  // leaf once the wave is done.
  logic                         edit_start;
  hem_node_t                    edit_node;
  logic                         edit_started_q;
  logic                         edit_done;
  logic                         edit_found;
  logic                         edit_bound_found;
  logic                         edit_longer_found;
  hem_value_t                   edit_longer_value;
  hem_value_t                   edit_longer_under;
  logic                         edit_bound_addr_found;
  hem_value_t                   edit_bound_value;
  logic       [      COUNT_W:0] edit_count;
  hem_entry_t [MAX_ENTRIES-1:0] edit_entries;
  logic       [MAX_ENTRIES-1:0] edit_start_slot;
  logic       [MAX_ENTRIES-1:0] edit_bound_slot;

  assign edit_start = kind == KIND_TREE && !edit_started_q &&
      (leaf_tap[0] || (state_q == S_DECIDE && !leaf_seen[0]));
  assign edit_node = leaf_tap[0] ? leaf_tap_node[0] : '0;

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
      .held_node_i       (leaf[0]),
      .remove_i          (remove_q),
      .start_addr_i      (start_q),
      .bound_addr_i      (bound_q),
      .bound_valid_i     (bound_valid_q),
      .len_i             (len_q),
      .next_hop_i        (cmd_q.next_hop),
      .done_o            (edit_done),
      .found_o           (edit_found),
      .bound_found_o     (edit_bound_found),
      .longer_found_o    (edit_longer_found),
      .longer_value_o    (edit_longer_value),
      .longer_under_o    (edit_longer_under),
      .bound_addr_found_o(edit_bound_addr_found),
      .bound_value_o     (edit_bound_value),
      .new_count_o       (edit_count),
      .entries_o         (edit_entries),
      .start_slot_o      (edit_start_slot),
      .bound_slot_o      (edit_bound_slot)
  );

  // OUTCOME
  logic                      decide_ready;
  hem_status_e               decide_status;
  logic                      decide_alloc;
  logic        [CLASS_W-1:0] decide_class;
  logic                      decide_node;
  logic                      decide_root;
  logic                      decide_root_valid;
  logic                      decide_default;
  logic                      decide_ovf;
  logic                      decide_free;
  logic        [CLASS_W-1:0] decide_free_class;
  logic        [  PTR_W-1:0] decide_free_ptr;
  logic                      decide_delta;
  hem_node_t                 new_leaf;

  assign decide_ready = map_done_q &&
      (kind != KIND_TREE || (edit_started_q && edit_done && !inner_busy[0]));

  hem_cmd_outcome #(
      .CFG(CFG)
  ) u_outcome (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .default_i              (default_q),
      .overflow_i             (overflow_q),
      .remove_i               (remove_q),
      .map_ok_i               (map_ok_q),
      .family_i               (cmd_q.family),
      .len_i                  (len_q),
      .next_hop_i             (cmd_q.next_hop),
      .start_i                (start_q),
      .bound_i                (bound_q),
      .bound_valid_i          (bound_valid_q),
      .root_seen_i            (root_seen[0]),
      .tree_root_valid_i      (root[0].valid),
      .tree_root_stage_i      (root[0].stage),
      .default_seen_i         (default_seen[0]),
      .default_present_i      (dflt[0].valid),
      .leaf_seen_i            (leaf_seen),
      .leaf_ptr_i             (leaf_ptr),
      .inner_touch_i          (inner_touch[0]),
      .inner_match_i          (inner_match[0]),
      .rsp_seen_i             (rsp_seen),
      .rsp_i                  (rsp),
      .ovf_seen_i             (ovf_seen_q),
      .ovf_hit_i              (ovf_rsp_q.hit),
      .ovf_index_i            (ovf_rsp_q.index),
      .edit_found_i           (edit_found),
      .edit_bound_found_i     (edit_bound_found),
      .edit_longer_found_i    (edit_longer_found),
      .edit_longer_value_i    (edit_longer_value),
      .edit_longer_under_i    (edit_longer_under),
      .edit_bound_addr_found_i(edit_bound_addr_found),
      .edit_bound_value_i     (edit_bound_value),
      .edit_count_i           (edit_count),
      .edit_entries_i         (edit_entries),
      .edit_start_slot_i      (edit_start_slot),
      .edit_bound_slot_i      (edit_bound_slot),
      .status_o               (decide_status),
      .alloc_o                (decide_alloc),
      .class_o                (decide_class),
      .write_node_o           (decide_node),
      .write_root_o           (decide_root),
      .root_valid_o           (decide_root_valid),
      .write_default_o        (decide_default),
      .write_ovf_o            (decide_ovf),
      .free_o                 (decide_free),
      .free_class_o           (decide_free_class),
      .free_ptr_o             (decide_free_ptr),
      .delta_o                (decide_delta),
      .new_leaf_o             (new_leaf)
  );

  // WRITE SET
  hem_status_e                 status_q;
  logic        [  CLASS_W-1:0] alloc_class_q;
  logic                        write_node_q;
  logic                        write_root_q;
  logic                        root_valid_q;
  logic                        write_default_q;
  logic                        write_ovf_q;
  logic        [    PTR_W-1:0] node_ptr_q;
  hem_node_t                   node_q;
  logic        [OVF_IDX_W-1:0] ovf_index_q;
  logic                        free_pending_q;
  hem_free_t                   free_q;
  logic                        delta_q;
  logic                        release_q;
  logic                        cpl_taken_q;
  logic        [ FRAMES_W-1:0] frames_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q         <= S_IDLE;
      status_q        <= ST_SUCCESS;
      write_node_q    <= 1'b0;
      write_root_q    <= 1'b0;
      root_valid_q    <= 1'b0;
      write_default_q <= 1'b0;
      write_ovf_q     <= 1'b0;
      free_pending_q  <= 1'b0;
      delta_q         <= 1'b0;
      release_q       <= 1'b0;
      cpl_taken_q     <= 1'b0;
      frames_q        <= '0;
      alloc_class_q   <= '0;
    end else begin
      state_q   <= state_next;
      release_q <= state_q == S_POP && pop_done_i;

      if (grant_valid_i && grant_ready_o) begin
        frames_q <= FRAMES_W'(slot_i == '0);
      end else if (state_q != S_IDLE && slot_i == '0 && frames_q != '1) begin
        frames_q <= frames_q + 1'b1;
      end

      case (state_q)
        S_IDLE: begin
          write_node_q    <= 1'b0;
          write_root_q    <= 1'b0;
          write_default_q <= 1'b0;
          write_ovf_q     <= 1'b0;
          free_pending_q  <= 1'b0;
          delta_q         <= 1'b0;
          cpl_taken_q     <= 1'b0;
        end

        S_PREP: begin
          if (bad_q) begin
            status_q <= ST_BAD_CMD;
          end
        end

        S_DECIDE: begin
          if (decide_ready) begin
            status_q        <= decide_status;
            alloc_class_q   <= decide_class;
            write_node_q    <= decide_node;
            write_root_q    <= decide_root;
            root_valid_q    <= decide_root_valid;
            write_default_q <= decide_default;
            write_ovf_q     <= decide_ovf;
            free_pending_q  <= decide_free;
            delta_q         <= decide_delta;
          end
        end

        S_ADMIT: begin
          if (adm_done_i && !adm_rsp_i.ok) begin
            status_q     <= alloc_class_q == CLASS_W'(CLASS_OVF) ? ST_OVF_FULL : adm_rsp_i.status;
            write_node_q <= 1'b0;
            write_root_q <= 1'b0;
            write_ovf_q  <= 1'b0;
            delta_q      <= 1'b0;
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
    if (state_q == S_DECIDE && decide_ready) begin
      node_q      <= new_leaf;
      node_ptr_q  <= leaf_ptr[0];
      ovf_index_q <= ovf_rsp_q.index;
      free_q      <= '{partition: part_q, class_id: decide_free_class, ptr: decide_free_ptr};
    end
    if (state_q == S_POP && pop_done_i) begin
      node_ptr_q  <= pop_ptr_i;
      ovf_index_q <= pop_ptr_i[OVF_IDX_W-1:0];
    end
  end

  // CONTROL
  always_comb begin
    state_next = state_q;
    case (state_q)
      S_IDLE:       if (grant_valid_i && grant_ready_o) state_next = S_SETUP;
      S_SETUP:      state_next = S_PREP;
      S_PREP:       state_next = bad_q ? S_CPL : S_PROBE;
      S_PROBE:      if (wave_ready_i) state_next = S_PROBE_WAIT;
      S_PROBE_WAIT: if (wave_done_i) state_next = S_DECIDE;
      S_DECIDE: begin
        if (decide_ready) begin
          if (decide_status != ST_SUCCESS) begin
            state_next = S_CPL;
          end else if (decide_alloc) begin
            state_next = S_ADMIT;
          end else begin
            state_next = S_WRITE;
          end
        end
      end
      S_ADMIT:      if (adm_done_i) state_next = adm_rsp_i.ok ? S_POP : S_CPL;
      S_POP:        if (pop_done_i) state_next = S_WRITE;
      S_WRITE:      if (wave_ready_i) state_next = S_WRITE_WAIT;
      S_WRITE_WAIT: if (wave_done_i) state_next = S_CPL;
      S_CPL:        if (cpl_ready_i) state_next = S_STEP;
      S_STEP:       state_next = S_IDLE;
      default:      state_next = S_IDLE;
    endcase
  end

  // SCHEDULER AND MAP PORTS
  // No grant is taken while the engine is held in reset.
  logic awake_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awake_q <= 1'b0;
    end else begin
      awake_q <= 1'b1;
    end
  end

  assign grant_ready_o = awake_q && state_q == S_IDLE;
  assign engine_vrf_o  = '{valid: state_q != S_IDLE, vrf: cmd_q.vrf};

  assign cpl_valid_o   = state_q == S_CPL;
  assign cpl_o         = '{partition: part_q, cookie: cmd_q.cookie, status: status_q};

  assign step_valid_o  = state_q == S_STEP;

  // Slot-0 cycles from the grant to the step, both ends included. A step
  // that saw none is still charged one frame so that no step runs free.
  logic [FRAMES_W-1:0] frames_total;

  always_comb begin
    frames_total = frames_q;
    if (slot_i == '0 && frames_q != '1) begin
      frames_total = frames_q + 1'b1;
    end
    if (frames_total == '0) begin
      frames_total = FRAMES_W'(1);
    end
  end

  always_comb begin
    step_o           = '0;
    step_o.partition = part_q;
    step_o.frames    = frames_total;
    step_o.finished  = 1'b1;
  end

  assign route_delta_o = '{valid: step_valid_o && delta_q, vrf: cmd_q.vrf, decrement: remove_q};

  // ALLOCATOR PORTS
  always_comb begin
    adm_o = '0;
    adm_o.partition = part_q;
    adm_o.count[alloc_class_q] = 3'd1;
  end

  // Admission and pop requests are single-cycle pulses, sent on entering
  // their state. The allocator starts a new request in every cycle it sees one.
  state_e state_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_last_q <= S_IDLE;
    end else begin
      state_last_q <= state_q;
    end
  end

  assign adm_valid_o   = state_q == S_ADMIT && state_last_q != S_ADMIT;
  assign adm_release_o = release_q;
  assign pop_valid_o   = state_q == S_POP && state_last_q != S_POP;
  assign pop_class_o   = alloc_class_q;
  assign free_valid_o  = state_q == S_WRITE_WAIT && wave_done_i && free_pending_q;
  assign free_o        = free_q;

  // WAVES
  hem_wave_build #(
      .CFG(CFG)
  ) u_wave_build (
      .clk            (clk),
      .rst_n          (rst_n),
      .probe_i        (state_q == S_PROBE),
      .default_i      (default_q),
      .overflow_i     (overflow_q),
      .remove_i       (remove_q),
      .vrf_i          (cmd_q.vrf),
      .family_i       (cmd_q.family),
      .len_i          (cmd_q.len),
      .next_hop_i     (cmd_q.next_hop),
      .start_i        (start_q),
      .bound_i        (bound_q),
      .bound_valid_i  (bound_valid_q),
      .ovf_prefix_i   (ovf_prefix_q),
      .write_node_i   (write_node_q),
      .write_root_i   (write_root_q),
      .root_valid_i   (root_valid_q),
      .write_default_i(write_default_q),
      .write_ovf_i    (write_ovf_q),
      .node_ptr_i     (node_ptr_q),
      .node_i         (node_q),
      .ovf_index_i    (ovf_index_q),
      .wave_o         (wave_o)
  );

  assign wave_valid_o = state_q == S_PROBE || state_q == S_WRITE;

  // Kept for the assertions below only.
  logic unused_assertion_state;
  assign unused_assertion_state = ^{wave_busy_q, cpl_taken_q};

  // ASSERTIONS
  // Lint reads the reset in disable iff as a synchronous use of rst_n.
  // verilator lint_off SYNCASYNCNET
`ifndef SYNTHESIS
  // The checks read only the fields they judge.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic bit node_sorted(hem_node_t node);
    for (int unsigned i = 1; i < MAX_ENTRIES; i++) begin
      if (COUNT_W'(i) < node.count &&
          {node.entries[i-1].addr, node.entries[i-1].code} >=
          {node.entries[i].addr, node.entries[i].code}) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic bit ops_disjoint(hem_wave_t wave);
    for (int unsigned a = 0; a < WAVE_WRITES; a++) begin
      for (int unsigned b = a + 1; b < WAVE_WRITES; b++) begin
        if (wave.ops[a].valid && wave.ops[b].valid && wave.ops[a].target == wave.ops[b].target &&
            (wave.ops[a].target != TGT_NODE ||
             (wave.ops[a].family == wave.ops[b].family && wave.ops[a].stage == wave.ops[b].stage)))
        begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  function automatic bit node_writes_ok(hem_wave_t wave);
    for (int unsigned a = 0; a < WAVE_WRITES; a++) begin
      if (wave.ops[a].valid && wave.ops[a].target == TGT_NODE && wave.ops[a].op == MNT_WRITE &&
          (!node_sorted(
              wave.ops[a].node
          ) || 32'(wave.ops[a].node.count) > max_entries(
              CFG, wave.ops[a].family
          ))) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic bit root_writes_ok(hem_wave_t wave);
    for (int unsigned a = 0; a < WAVE_WRITES; a++) begin
      if (wave.ops[a].valid && wave.ops[a].target == TGT_ROOT && wave.ops[a].root.valid &&
          (!has_memory(
              CFG, wave.ops[a].family, 32'(wave.ops[a].root.stage)
          ) || 32'(wave.ops[a].root.ptr) >= depth(
              CFG, wave.ops[a].family, 32'(wave.ops[a].root.stage)
          ))) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  assert property (@(posedge clk) disable iff (!rst_n)
      grant_valid_i && grant_ready_o |-> state_q == S_IDLE)
  else $error("hem_tree_engine: grant taken while a command is held");

  assert property (@(posedge clk) disable iff (!rst_n) step_valid_o |-> cpl_taken_q)
  else $error("hem_tree_engine: step before its completion");

  assert property (@(posedge clk) disable iff (!rst_n) step_valid_o |-> step_o.finished)
  else $error("hem_tree_engine: unfinished step");

  assert property (@(posedge clk) disable iff (!rst_n) wave_valid_o |-> !wave_busy_q)
  else $error("hem_tree_engine: wave offered before the previous one is done");

  assert property (@(posedge clk) disable iff (!rst_n)
      wave_valid_o && !wave_ready_i |=> wave_valid_o && $stable(
      wave_o
  ))
  else $error("hem_tree_engine: wave changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n) wave_valid_o |-> ops_disjoint(wave_o))
  else $error("hem_tree_engine: two operations on one memory in a wave");

  assert property (@(posedge clk) disable iff (!rst_n) wave_valid_o |-> node_writes_ok(wave_o))
  else $error("hem_tree_engine: node write unsorted or over full");

  assert property (@(posedge clk) disable iff (!rst_n) wave_valid_o |-> root_writes_ok(wave_o))
  else $error("hem_tree_engine: root write outside the root stage's memory");

  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_valid_o && !cpl_ready_i |=> cpl_valid_o && $stable(
      cpl_o
  ))
  else $error("hem_tree_engine: completion changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n) cpl_valid_o |-> !wave_busy_q)
  else $error("hem_tree_engine: completion before the last wave is done");

  assert property (@(posedge clk) disable iff (!rst_n) adm_valid_o |=> !adm_valid_o)
  else $error("hem_tree_engine: admission request longer than one cycle");

  assert property (@(posedge clk) disable iff (!rst_n) pop_valid_o |=> !pop_valid_o)
  else $error("hem_tree_engine: pop request longer than one cycle");

  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == S_ADMIT && state_last_q == S_ADMIT |-> adm_o == $past(
      adm_o
  ))
  else $error("hem_tree_engine: admission request changed while it is decided");

  assert property (@(posedge clk) disable iff (!rst_n)
      part_query_o.valid && !part_answer_i.valid |=> part_query_o.valid && $stable(
      part_query_o
  ))
  else $error("hem_tree_engine: partition query dropped");

  assert property (@(posedge clk) disable iff (!rst_n) free_valid_o |-> wave_done_i)
  else $error("hem_tree_engine: free outside the unlink wave's done");

  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == S_DECIDE && decide_ready && kind == KIND_TREE && map_ok_q && root[0].valid
      |-> leaf_seen[0] && leaf_seen[1])
  else $error("hem_tree_engine: probe of a valid root returned no leaf");

  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == S_DECIDE && decide_ready && map_ok_q |->
      (kind != KIND_DEFAULT || default_seen[0]) && (kind != KIND_OVF || ovf_seen_q))
  else $error("hem_tree_engine: probe wave ended without its answer");
`endif

endmodule
