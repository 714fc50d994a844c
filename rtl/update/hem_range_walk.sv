// Range rewriter: covered-interval walk between the engine and the maintenance sequencer.
module hem_range_walk
  import hem_pkg::*;
#(
    parameter hem_cfg_t CFG = HEM_CFG_FULL,
    localparam int unsigned SLOT_W = $clog2(CFG.frame_len)
) (
    input  logic                                                clk,
    input  logic                                                rst_n,
    input  logic           [   SLOT_W-1:0]                      slot_i,
    input  logic           [ FRAMES_W-1:0]                      chunk_frames_i,
    input  logic                                                others_wait_i,
    input  logic                                                walk_valid_i,
    output logic                                                walk_ready_o,
    input  hem_walk_req_t                                       walk_i,
    output logic                                                walk_done_o,
    output hem_walk_rsp_t                                       walk_rsp_o,
    input  logic                                                engine_wave_valid_i,
    output logic                                                engine_wave_ready_o,
    input  hem_wave_t                                           engine_wave_i,
    output logic                                                wave_valid_o,
    input  logic                                                wave_ready_i,
    output hem_wave_t                                           wave_o,
    input  logic           [WAVE_ID_W-1:0]                      wave_id_i,
    input  logic                                                wave_done_i,
    input  logic           [WAVE_ID_W-1:0]                      wave_done_id_i,
    input  hem_tap_root_t  [          1:0]                      tap_root_i,
    input  hem_tap_node_t  [          1:0][1:0][MAX_STAGES-1:0] tap_node_i,
    input  hem_probe_rsp_t [          1:0]                      probe_rsp_i
);

  localparam int unsigned LEAF_STAGE = CFG.stages - 1;
  localparam int unsigned PARENT_STAGE = (CFG.stages > 1) ? CFG.stages - 2 : 0;
  localparam int unsigned IDS = 1 << WAVE_ID_W;
  localparam int unsigned LANES = 2;

  typedef enum logic [3:0] {
    S_IDLE      = 4'd0,
    S_PROBE     = 4'd1,
    S_CAPTURE   = 4'd2,
    S_JUDGE     = 4'd3,
    S_BUILD     = 4'd4,
    S_WRITE     = 4'd5,
    S_NEXT      = 4'd6,
    S_DRAIN     = 4'd7,
    S_READ      = 4'd8,
    S_READ_WAIT = 4'd9,
    S_HINT      = 4'd10,
    S_RESUME    = 4'd11
  } state_e;

  state_e                        state_q;

  // REQUEST AND CURSOR
  // The cursor is a full {addr, code} key. A resume only has the address, so
  // it may see the last node of the previous chunk again. A chunk that stops
  // on its own start address keeps the code in the resume table below.
  hem_walk_req_t                 req_q;
  logic          [   ADDR_W-1:0] cursor_addr_q;
  logic          [   CODE_W-1:0] cursor_code_q;
  logic                          second_valid_q;  // lane 1 probes the next sibling
  logic          [   ADDR_W-1:0] second_addr_q;
  logic          [   CODE_W-1:0] second_code_q;
  logic                          dual_q;  // both lanes probe the cursor after an error
  logic          [WAVE_ID_W-1:0] probe_id_q;
  logic          [    LANES-1:0] probed_q;
  logic                          walk_accept;
  logic                          wave_accept;

  assign walk_ready_o = state_q == S_IDLE;
  assign walk_accept  = walk_valid_i && walk_ready_o;

  // FRAMES
  // A chunk ends at the next node boundary once it has held the engine for B
  // frames, or as soon as another partition waits. Every batch boundary
  // comes after a finished node, so a chunk always makes progress.
  logic [FRAMES_W-1:0] frames_q;
  logic                chunk_over;
  logic                chunk_end;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frames_q <= '0;
    end else if (walk_accept) begin
      frames_q <= walk_i.frames;
    end else if (state_q != S_IDLE && slot_i == '0 && frames_q != '1) begin
      frames_q <= frames_q + 1'b1;
    end
  end

  assign chunk_over = frames_q >= chunk_frames_i;
  assign chunk_end  = chunk_over || others_wait_i;

  // WAVES IN FLIGHT
  logic [IDS-1:0] mine_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mine_q <= '0;
    end else begin
      for (int unsigned id = 0; id < IDS; id++) begin
        if (wave_accept && wave_id_i == WAVE_ID_W'(id)) begin
          mine_q[id] <= 1'b1;
        end else if (wave_done_i && wave_done_id_i == WAVE_ID_W'(id)) begin
          mine_q[id] <= 1'b0;
        end
      end
    end
  end

  // LANE CAPTURE
  logic                                                   capture_live_q;
  logic           [LANES-1:0][    ADDR_W-1:0]             lane_key;
  logic           [LANES-1:0][    CODE_W-1:0]             lane_code;
  logic           [LANES-1:0]                             busy;
  logic           [LANES-1:0]                             root_seen;
  logic           [LANES-1:0]                             root_bad;
  hem_root_t      [LANES-1:0]                             root;
  logic           [LANES-1:0]                             rsp_seen;
  hem_probe_rsp_t [LANES-1:0]                             rsp;
  logic           [LANES-1:0][MAX_STAGES-1:0]             seen;
  logic           [LANES-1:0][MAX_STAGES-1:0]             bad;
  logic           [LANES-1:0][MAX_STAGES-1:0][ PTR_W-1:0] ptr;
  hem_node_t      [LANES-1:0][MAX_STAGES-1:0]             node;
  logic           [LANES-1:0][MAX_STAGES-1:0]             change;
  logic           [LANES-1:0][MAX_STAGES-1:0]             next_valid;
  logic           [LANES-1:0][MAX_STAGES-1:0][ADDR_W-1:0] next_addr;
  logic           [LANES-1:0][MAX_STAGES-1:0][CODE_W-1:0] next_code;
  logic           [LANES-1:0][MAX_STAGES-1:0]             second_valid;
  logic           [LANES-1:0][MAX_STAGES-1:0][ADDR_W-1:0] second_addr;
  logic           [LANES-1:0][MAX_STAGES-1:0][CODE_W-1:0] second_code;
  logic           [LANES-1:0][MAX_STAGES-1:0][ PTR_W-1:0] child;
  logic                                                   probe_accept;
  logic                                                   read_accept;

  assign lane_key[0]  = cursor_addr_q;
  assign lane_code[0] = cursor_code_q;
  assign lane_key[1]  = dual_q ? cursor_addr_q : second_addr_q;
  assign lane_code[1] = dual_q ? cursor_code_q : second_code_q;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    hem_walk_rewrite #(
        .CFG(CFG)
    ) u_rewrite (
        .clk           (clk),
        .rst_n         (rst_n),
        .clear_i       (probe_accept),
        .enable_i      (capture_live_q),
        .wave_i        (probe_id_q),
        .family_i      (req_q.family),
        .key_i         (lane_key[lane]),
        .code_i        (lane_code[lane]),
        .from_i        (req_q.from),
        .to_i          (req_q.to),
        .below_i       (req_q.below),
        .len_i         (req_q.len),
        .value_i       (req_q.value),
        .tap_root_i    (tap_root_i[lane]),
        .tap_node_i    (tap_node_i[lane]),
        .probe_rsp_i   (probe_rsp_i[lane]),
        .busy_o        (busy[lane]),
        .root_seen_o   (root_seen[lane]),
        .root_bad_o    (root_bad[lane]),
        .root_o        (root[lane]),
        .rsp_seen_o    (rsp_seen[lane]),
        .rsp_o         (rsp[lane]),
        .seen_o        (seen[lane]),
        .bad_o         (bad[lane]),
        .ptr_o         (ptr[lane]),
        .node_o        (node[lane]),
        .change_o      (change[lane]),
        .next_valid_o  (next_valid[lane]),
        .next_addr_o   (next_addr[lane]),
        .next_code_o   (next_code[lane]),
        .second_valid_o(second_valid[lane]),
        .second_addr_o (second_addr[lane]),
        .second_code_o (second_code[lane]),
        .child_o       (child[lane])
    );
  end

  // A lane whose path reached the leaf with no bad word is judged as soon as
  // the leaf is rewritten, three cycles before its answer comes, so that the
  // next probe makes the following slot.
  logic [LANES-1:0] path_clean;
  logic             captured;

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      path_clean[lane] = root_seen[lane] && !root_bad[lane] && root[lane].valid
          && seen[lane][LEAF_STAGE] && (seen[lane] & bad[lane]) == '0;
    end
  end

  assign captured = capture_live_q && (rsp_seen | path_clean | ~probed_q) == '1 && busy == '0;

  // PATH VIEW
  // After an error both lanes hold the same path, one replica each. Each
  // stage is taken from lane 0 unless its word there is missing or bad.
  logic      [MAX_STAGES-1:0]            good0;
  logic      [MAX_STAGES-1:0]            good1;
  logic      [MAX_STAGES-1:0]            pick1;
  logic      [MAX_STAGES-1:0]            view_seen;
  logic      [MAX_STAGES-1:0][PTR_W-1:0] view_ptr;
  hem_node_t [MAX_STAGES-1:0]            view_node;
  logic      [MAX_STAGES-1:0]            view_change;
  logic      [MAX_STAGES-1:0][PTR_W-1:0] view_child;
  logic                                  root_good;
  hem_root_t                             view_root;
  logic      [     LANES-1:0]            lane_bad;

  always_comb begin
    good0 = seen[0] & ~bad[0];
    good1 = seen[1] & ~bad[1];
    pick1 = dual_q ? ~good0 : '0;
    for (int unsigned stage = 0; stage < MAX_STAGES; stage++) begin
      view_seen[stage]   = pick1[stage] ? good1[stage] : seen[0][stage];
      view_ptr[stage]    = pick1[stage] ? ptr[1][stage] : ptr[0][stage];
      view_node[stage]   = pick1[stage] ? node[1][stage] : node[0][stage];
      view_change[stage] = pick1[stage] ? change[1][stage] : change[0][stage];
      view_child[stage]  = pick1[stage] ? child[1][stage] : child[0][stage];
    end
    root_good = (root_seen[0] && !root_bad[0]) || (root_seen[1] && !root_bad[1]);
    view_root = (root_seen[0] && !root_bad[0]) ? root[0] : root[1];
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      lane_bad[lane] = probed_q[lane] && ((rsp_seen[lane] && rsp[lane].error)
          || (root_seen[lane] && root_bad[lane])
          || |(seen[lane] & bad[lane]));
    end
  end

  // MISSING WORDS
  // A lane stops reading below a bad word. When the two replicas are bad in
  // different words of one path, the first stage with no good word was read
  // by one lane at most, and a maintenance read fetches both replicas of it.
  // A stage read bad in both replicas fails the walk.
  logic               path_bad;
  logic               double_bad;
  logic [STAGE_W-1:0] missing_stage;
  logic [  PTR_W-1:0] missing_ptr;

  always_comb begin
    logic found;
    found         = 1'b0;
    path_bad      = !root_good;
    double_bad    = !root_good;
    missing_stage = '0;
    missing_ptr   = '0;
    if (root_good && view_root.valid) begin
      for (int unsigned stage = 0; stage < CFG.stages; stage++) begin
        if (!found && STAGE_W'(stage) >= view_root.stage && !(good0[stage] || good1[stage])) begin
          found = 1'b1;
          path_bad = 1'b1;
          double_bad = seen[0][stage] && seen[1][stage];
          missing_stage = STAGE_W'(stage);
          missing_ptr   = (STAGE_W'(stage) == view_root.stage) ? view_root.ptr
              : view_child[(stage+MAX_STAGES-1)%MAX_STAGES];
        end
      end
    end
  end

  logic lane_retry;
  logic path_fail;

  assign lane_retry = !dual_q && lane_bad != '0;
  assign path_fail  = dual_q && path_bad && double_bad;

  // JUDGE
  // Writes still to make, one per node, and the separator after the last
  // leaf: the next entry in the lowest ancestor that has one.
  logic [MAX_STAGES-1:0]                 written_q;  // node already rewritten by this walk
  logic [MAX_STAGES-1:0][     PTR_W-1:0] written_ptr_q;
  logic [     LANES-1:0][MAX_STAGES-1:0] pend_q;
  logic [     LANES-1:0][MAX_STAGES-1:0] pend;
  logic                                  last_lane;
  logic                                  sep_valid;
  logic [    ADDR_W-1:0]                 sep_addr;
  logic [    CODE_W-1:0]                 sep_code;
  logic                                  sep_parent;
  logic                                  sep_second_valid;
  logic [    ADDR_W-1:0]                 sep_second_addr;
  logic [    CODE_W-1:0]                 sep_second_code;
  logic                                  sep_valid_q;
  logic [    ADDR_W-1:0]                 sep_addr_q;
  logic [    CODE_W-1:0]                 sep_code_q;
  logic                                  sep_second_valid_q;
  logic [    ADDR_W-1:0]                 sep_second_addr_q;
  logic [    CODE_W-1:0]                 sep_second_code_q;

  always_comb begin
    for (int unsigned stage = 0; stage < MAX_STAGES; stage++) begin
      pend[0][stage] = view_seen[stage] && view_change[stage]
          && !(written_q[stage] && written_ptr_q[stage] == view_ptr[stage]);
      pend[1][stage] = !dual_q && probed_q[1] && seen[1][stage] && change[1][stage]
          && !(written_q[stage] && written_ptr_q[stage] == ptr[1][stage])
          && !(view_seen[stage] && view_ptr[stage] == ptr[1][stage]);
    end
  end

  assign last_lane = !dual_q && probed_q[1];

  always_comb begin
    sep_valid        = 1'b0;
    sep_addr         = '0;
    sep_code         = '0;
    sep_parent       = 1'b0;
    sep_second_valid = 1'b0;
    sep_second_addr  = '0;
    sep_second_code  = '0;
    for (int unsigned stage = 0; stage < LEAF_STAGE; stage++) begin
      logic lane;
      logic in_path;
      lane    = last_lane || pick1[stage];
      in_path = last_lane ? seen[1][stage] : view_seen[stage];
      if (in_path && next_valid[lane][stage]) begin
        sep_valid        = 1'b1;
        sep_addr         = next_addr[lane][stage];
        sep_code         = next_code[lane][stage];
        sep_parent       = stage == LEAF_STAGE - 1;
        sep_second_valid = second_valid[lane][stage];
        sep_second_addr  = second_addr[lane][stage];
        sep_second_code  = second_code[lane][stage];
      end
    end
  end

  // RESUME TABLE
  // One row per partition, keyed by VRF. A VRF belongs to one partition and a
  // partition holds at most one suspended walk, so the rows never run out
  // unless a suspended walk is dropped. A chunk that would stop on its start
  // address and finds no row goes on past that address instead.
  localparam int unsigned HINTS = CFG.partitions;
  localparam int unsigned HINT_W = $clog2(HINTS);

  logic [ HINTS-1:0]             hint_valid_q;
  logic [ HINTS-1:0][ VRF_W-1:0] hint_vrf_q;
  logic [ HINTS-1:0]             hint_family_q;
  logic [ HINTS-1:0][ADDR_W-1:0] hint_addr_q;
  logic [ HINTS-1:0][CODE_W-1:0] hint_code_q;
  logic [ HINTS-1:0]             hint_match;
  logic                          hint_hit_q;  // row of this VRF
  logic [HINT_W-1:0]             hint_slot_q;  // that row, else a free one
  logic                          hint_room_q;  // a row to stop in
  logic [ADDR_W-1:0]             hint_addr_sel_q;
  logic [CODE_W-1:0]             hint_code_sel_q;
  logic [CODE_W-1:0]             start_code_q;
  logic                          hint_stop;
  logic                          hint_store;

  always_comb begin
    for (int unsigned row = 0; row < HINTS; row++) begin
      hint_match[row] = hint_valid_q[row] && hint_vrf_q[row] == req_q.vrf
          && hint_family_q[row] == req_q.family;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hint_hit_q  <= 1'b0;
      hint_room_q <= 1'b0;
      hint_slot_q <= '0;
    end else if (state_q == S_HINT) begin
      hint_hit_q  <= hint_match != '0;
      hint_room_q <= hint_match != '0 || hint_valid_q != '1;
      hint_slot_q <= '0;
      for (int unsigned row = HINTS; row > 0; row--) begin
        if (!hint_valid_q[row-1]) begin
          hint_slot_q <= HINT_W'(row - 1);
        end
      end
      for (int unsigned row = 0; row < HINTS; row++) begin
        if (hint_match[row]) begin
          hint_slot_q <= HINT_W'(row);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == S_HINT) begin
      hint_addr_sel_q <= '0;
      hint_code_sel_q <= '0;
      for (int unsigned row = 0; row < HINTS; row++) begin
        if (hint_match[row]) begin
          hint_addr_sel_q <= hint_addr_q[row];
          hint_code_sel_q <= hint_code_q[row];
        end
      end
    end
  end

  // The row of this VRF is used once, then cleared or written again.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hint_valid_q <= '0;
    end else if (state_q == S_RESUME && hint_hit_q) begin
      hint_valid_q[hint_slot_q] <= 1'b0;
    end else if (hint_store) begin
      hint_valid_q[hint_slot_q] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (hint_store) begin
      hint_vrf_q[hint_slot_q]    <= req_q.vrf;
      hint_family_q[hint_slot_q] <= req_q.family;
      hint_addr_q[hint_slot_q]   <= sep_addr_q;
      hint_code_q[hint_slot_q]   <= sep_code_q;
    end
  end

  // WRITE WAVES
  // Each wave takes up to WAVE_WRITES pending nodes of distinct stages, lane
  // 0 first. Two leaves of one batch share a memory and go in two waves.
  hem_wave_t                             write_wave_q;
  logic      [LANES-1:0][MAX_STAGES-1:0] picked_q;
  logic      [LANES-1:0][MAX_STAGES-1:0] picked;
  hem_wave_t                             write_wave;

  always_comb begin
    int unsigned taken;
    logic lane;
    taken      = 0;
    lane       = 1'b0;
    picked     = '0;
    write_wave = '0;
    for (int unsigned stage = 0; stage < MAX_STAGES; stage++) begin
      lane = !pend_q[0][stage];
      if (taken < WAVE_WRITES && (pend_q[0][stage] || pend_q[1][stage])) begin
        picked[lane][stage] = 1'b1;
        write_wave.ops[taken] = '{
            valid: 1'b1,
            op: MNT_WRITE,
            target: TGT_NODE,
            family: req_q.family,
            stage: STAGE_W'(stage),
            addr: lane ? ptr[1][stage] : view_ptr[stage],
            node: lane ? node[1][stage] : view_node[stage],
            root: '0,
            dflt: '0,
            ovf: '0
        };
        taken++;
      end
    end
  end

  // READ WAVE
  logic      [STAGE_W-1:0] read_stage_q;
  logic      [  PTR_W-1:0] read_ptr_q;
  hem_wave_t               read_wave;

  always_comb begin
    read_wave = '0;
    read_wave.ops[0].valid = 1'b1;
    read_wave.ops[0].op = MNT_READ;
    read_wave.ops[0].target = TGT_NODE;
    read_wave.ops[0].family = req_q.family;
    read_wave.ops[0].stage = read_stage_q;
    read_wave.ops[0].addr = read_ptr_q;
  end

  // PROBE WAVE
  function automatic logic [KEY_W-1:0] request_key(logic family, logic [ADDR_W-1:0] addr);
    logic [KEY_W-1:0] key;
    key = '0;
    if (family) begin
      key[KEY_W-1-:CFG.key_w6] = addr[CFG.key_w6-1:0];
    end else begin
      key[CFG.key_w4-1:0] = addr[CFG.key_w4-1:0];
    end
    return key;
  endfunction

  hem_wave_t probe_wave;

  always_comb begin
    probe_wave = '0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      probe_wave.probe[lane] = '{
          valid: lane == 0 || dual_q || second_valid_q,
          wave: '0,
          vrf: req_q.vrf,
          family: req_q.family,
          key: request_key(req_q.family, lane_key[lane]),
          code: lane_code[lane]
      };
    end
  end

  // LEAF WRITES
  // When a batch needs writes in its leaves only, the leaves are copied here
  // and the next batch is probed first. Their writes follow in the frames
  // that the next probe spends in the lanes, so a leaf costs about two frames
  // instead of three.
  logic         [LANES-1:0]                 leaf_pend_q;
  hem_wave_op_t [LANES-1:0]                 leaf_op_q;
  logic                                     leaf_hold_q;  // a leaf write is on offer
  logic                                     leaf_lane_q;
  logic         [LANES-1:0][MAX_STAGES-1:0] leaf_mask;
  logic                                     leaves_only;
  logic                                     leaf_idle;
  hem_wave_t                                leaf_wave;

  always_comb begin
    leaf_mask = '0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      leaf_mask[lane][LEAF_STAGE] = 1'b1;
    end
  end

  assign leaves_only = pend != '0 && (pend & ~leaf_mask) == '0;
  assign leaf_idle   = leaf_pend_q == '0 && !leaf_hold_q;

  always_comb begin
    leaf_wave = '0;
    leaf_wave.ops[0] = leaf_op_q[leaf_lane_q];
  end

  // SEPARATOR AHEAD
  // The separator comes from the leaf's ancestors, which arrive three cycles
  // before the leaf. It is registered and compared while the leaf is still in
  // the rewrite pipeline, so that a batch with no writes above the leaves can
  // offer the next probe in the cycle after the leaf, in time for the next
  // slot.
  logic              upper_done;
  logic              ahead_stable_q;
  logic              ahead_cmp_q;
  logic              ahead_valid_q;
  logic [ADDR_W-1:0] ahead_addr_q;
  logic [CODE_W-1:0] ahead_code_q;
  logic              ahead_second_q;
  logic [ADDR_W-1:0] ahead_second_addr_q;
  logic [CODE_W-1:0] ahead_second_code_q;
  logic              ahead_go_q;  // separator inside the range
  logic              ahead_second_go_q;
  logic              fast;

  assign upper_done = CFG.stages > 1 && !dual_q && seen[0][PARENT_STAGE]
      && (!probed_q[1] || seen[1][PARENT_STAGE]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ahead_stable_q <= 1'b0;
      ahead_cmp_q    <= 1'b0;
    end else begin
      ahead_stable_q <= capture_live_q && upper_done && !probe_accept;
      ahead_cmp_q    <= capture_live_q && ahead_stable_q && !probe_accept;
    end
  end

  always_ff @(posedge clk) begin
    ahead_valid_q       <= sep_valid;
    ahead_addr_q        <= sep_addr;
    ahead_code_q        <= sep_code;
    ahead_second_q      <= sep_parent && sep_second_valid;
    ahead_second_addr_q <= sep_second_addr;
    ahead_second_code_q <= sep_second_code;
    ahead_go_q          <= ahead_valid_q && ahead_addr_q <= req_q.to;
    ahead_second_go_q   <= ahead_second_q && ahead_second_addr_q <= req_q.to;
  end

  assign fast = state_q == S_CAPTURE && captured && ahead_cmp_q && ahead_go_q && !dual_q
      && lane_bad == '0 && view_root.valid && (pend & ~leaf_mask) == '0 && leaf_idle
      && !chunk_end;

  // CONTROL
  logic          walk_valid;
  hem_wave_t     walk_wave;
  logic          done_q;
  hem_walk_rsp_t rsp_q;
  logic          finished_q;
  logic          error_q;
  logic          wrote_q;
  logic          sep_beyond;

  // An offered wave is held until taken. A leaf write is put on offer only
  // while the probe waits in the lanes, so the probe of the next batch goes
  // ahead of it.
  logic          leaf_start;
  logic          leaf_accept;

  assign walk_valid = leaf_hold_q || (state_q == S_PROBE) || (state_q == S_WRITE)
      || (state_q == S_READ);
  always_comb begin
    if (leaf_hold_q) begin
      walk_wave = leaf_wave;
    end else if (state_q == S_WRITE) begin
      walk_wave = write_wave_q;
    end else if (state_q == S_READ) begin
      walk_wave = read_wave;
    end else begin
      walk_wave = probe_wave;
    end
  end
  assign wave_accept = walk_valid && wave_ready_i;
  assign probe_accept = wave_accept && !leaf_hold_q && state_q == S_PROBE;
  assign leaf_accept = wave_accept && leaf_hold_q;
  assign read_accept = wave_accept && !leaf_hold_q && state_q == S_READ;
  assign leaf_start = !leaf_hold_q && leaf_pend_q != '0
      && (state_q == S_CAPTURE || state_q == S_JUDGE || state_q == S_DRAIN
      || state_q == S_READ_WAIT);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      leaf_pend_q <= '0;
      leaf_hold_q <= 1'b0;
      leaf_lane_q <= 1'b0;
    end else begin
      if (fast || (state_q == S_JUDGE && leaf_idle && !lane_retry && !(dual_q && path_bad)
          && view_root.valid && leaves_only)) begin
        leaf_pend_q <= {pend[1][LEAF_STAGE], pend[0][LEAF_STAGE]};
      end else if (leaf_accept) begin
        leaf_pend_q[leaf_lane_q] <= 1'b0;
      end
      if (leaf_start) begin
        leaf_hold_q <= 1'b1;
        leaf_lane_q <= !leaf_pend_q[0];
      end else if (leaf_accept) begin
        leaf_hold_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fast || (state_q == S_JUDGE && leaf_idle)) begin
      leaf_op_q[0] <= '{
          valid: 1'b1,
          op: MNT_WRITE,
          target: TGT_NODE,
          family: req_q.family,
          stage: STAGE_W'(LEAF_STAGE),
          addr: view_ptr[LEAF_STAGE],
          node: view_node[LEAF_STAGE],
          root: '0,
          dflt: '0,
          ovf: '0
      };
      leaf_op_q[1] <= '{
          valid: 1'b1,
          op: MNT_WRITE,
          target: TGT_NODE,
          family: req_q.family,
          stage: STAGE_W'(LEAF_STAGE),
          addr: ptr[1][LEAF_STAGE],
          node: node[1][LEAF_STAGE],
          root: '0,
          dflt: '0,
          ovf: '0
      };
    end
  end
  assign sep_beyond = !sep_valid_q || sep_addr_q > req_q.to;
  assign hint_stop   = state_q == S_NEXT && !sep_beyond && chunk_end
      && sep_addr_q == req_q.from && hint_room_q;
  assign hint_store = hint_stop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q            <= S_IDLE;
      capture_live_q     <= 1'b0;
      dual_q             <= 1'b0;
      second_valid_q     <= 1'b0;
      probed_q           <= '0;
      pend_q             <= '0;
      picked_q           <= '0;
      written_q          <= '0;
      finished_q         <= 1'b0;
      error_q            <= 1'b0;
      wrote_q            <= 1'b0;
      done_q             <= 1'b0;
      sep_valid_q        <= 1'b0;
      sep_second_valid_q <= 1'b0;
    end else begin
      done_q <= 1'b0;
      case (state_q)
        S_IDLE: begin
          if (walk_accept) begin
            state_q        <= S_HINT;
            dual_q         <= 1'b0;
            second_valid_q <= 1'b0;
            written_q      <= '0;
            finished_q     <= 1'b0;
            error_q        <= 1'b0;
            wrote_q        <= 1'b0;
          end
        end
        S_HINT: begin
          state_q <= S_RESUME;
        end
        S_RESUME: begin
          state_q <= S_PROBE;
        end
        S_PROBE: begin
          if (probe_accept) begin
            state_q        <= S_CAPTURE;
            capture_live_q <= 1'b1;
            probed_q       <= {dual_q || second_valid_q, 1'b1};
          end
        end
        S_CAPTURE: begin
          if (fast) begin
            state_q            <= S_PROBE;
            capture_live_q     <= 1'b0;
            pend_q             <= '0;
            sep_valid_q        <= 1'b1;
            sep_second_valid_q <= ahead_second_q;
            second_valid_q     <= ahead_second_go_q;
          end else if (captured) begin
            state_q        <= S_JUDGE;
            capture_live_q <= 1'b0;
          end
        end
        S_JUDGE: begin
          // The leaf writes of the previous batch go first.
          if (leaf_idle) begin
            pend_q             <= pend;
            sep_valid_q        <= sep_valid;
            sep_second_valid_q <= sep_parent && sep_second_valid;
            if (lane_retry) begin
              state_q        <= S_PROBE;
              dual_q         <= 1'b1;
              second_valid_q <= 1'b0;
            end else if (path_fail) begin
              state_q <= S_DRAIN;
              error_q <= 1'b1;
            end else if (dual_q && path_bad) begin
              state_q <= S_READ;
            end else if (!view_root.valid) begin
              state_q    <= S_DRAIN;
              finished_q <= 1'b1;
            end else if (pend != '0 && !leaves_only) begin
              state_q <= S_BUILD;
            end else begin
              state_q <= S_NEXT;
            end
          end
        end
        S_READ: begin
          if (read_accept) begin
            state_q        <= S_READ_WAIT;
            capture_live_q <= 1'b1;
          end
        end
        S_READ_WAIT: begin
          if (capture_live_q && !mine_q[probe_id_q] && busy == '0) begin
            state_q        <= S_JUDGE;
            capture_live_q <= 1'b0;
          end
        end
        S_BUILD: begin
          state_q  <= S_WRITE;
          picked_q <= picked;
        end
        S_WRITE: begin
          if (wave_accept && !leaf_hold_q) begin
            pend_q  <= pend_q & ~picked_q;
            wrote_q <= 1'b1;
            for (int unsigned stage = 0; stage < MAX_STAGES; stage++) begin
              if (picked_q[0][stage] || picked_q[1][stage]) begin
                written_q[stage] <= 1'b1;
              end
            end
            state_q <= ((pend_q & ~picked_q) != '0) ? S_BUILD : S_NEXT;
          end
        end
        S_NEXT: begin
          dual_q <= 1'b0;
          if (sep_beyond) begin
            state_q    <= S_DRAIN;
            finished_q <= 1'b1;
          end else if (chunk_end && (sep_addr_q > req_q.from || hint_room_q)) begin
            state_q <= S_DRAIN;
          end else begin
            state_q        <= S_PROBE;
            second_valid_q <= sep_second_valid_q && sep_second_addr_q <= req_q.to;
          end
        end
        S_DRAIN: begin
          if (mine_q == '0 && leaf_idle) begin
            state_q <= S_IDLE;
            done_q  <= 1'b1;
          end
        end
        default: state_q <= S_IDLE;
      endcase
      if (leaf_accept) begin
        wrote_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (walk_accept) begin
      req_q         <= walk_i;
      cursor_addr_q <= walk_i.from;
      cursor_code_q <= '0;
    end
    if (state_q == S_RESUME) begin
      start_code_q <= '0;
      if (hint_hit_q && hint_addr_sel_q == req_q.from) begin
        cursor_code_q <= hint_code_sel_q;
        start_code_q  <= hint_code_sel_q;
      end
    end
    if (probe_accept || read_accept) begin
      probe_id_q <= wave_id_i;
    end
    if (state_q == S_JUDGE) begin
      read_stage_q <= missing_stage;
      read_ptr_q   <= missing_ptr;
    end
    if (state_q == S_JUDGE) begin
      sep_addr_q        <= sep_addr;
      sep_code_q        <= sep_code;
      sep_second_addr_q <= sep_second_addr;
      sep_second_code_q <= sep_second_code;
    end
    if (state_q == S_BUILD) begin
      write_wave_q <= write_wave;
    end
    if (state_q == S_WRITE && wave_accept && !leaf_hold_q) begin
      for (int unsigned stage = 0; stage < MAX_STAGES; stage++) begin
        if (picked_q[0][stage]) begin
          written_ptr_q[stage] <= view_ptr[stage];
        end else if (picked_q[1][stage]) begin
          written_ptr_q[stage] <= ptr[1][stage];
        end
      end
    end
    if (state_q == S_NEXT && !sep_beyond) begin
      cursor_addr_q <= sep_addr_q;
      cursor_code_q <= sep_code_q;
      second_addr_q <= sep_second_addr_q;
      second_code_q <= sep_second_code_q;
    end
    if (fast) begin
      cursor_addr_q     <= ahead_addr_q;
      cursor_code_q     <= ahead_code_q;
      second_addr_q     <= ahead_second_addr_q;
      second_code_q     <= ahead_second_code_q;
      sep_addr_q        <= ahead_addr_q;
      sep_code_q        <= ahead_code_q;
      sep_second_addr_q <= ahead_second_addr_q;
      sep_second_code_q <= ahead_second_code_q;
    end
  end

  // RESPONSE
  always_comb begin
    rsp_q = '{
        finished: finished_q,
        wrote: wrote_q,
        error: error_q,
        next_key: (state_q == S_DRAIN || done_q) ? sep_addr_q : cursor_addr_q,
        frames: frames_q
    };
  end

  assign walk_done_o = done_q;
  assign walk_rsp_o  = rsp_q;

  // WAVE MUX
  // Engine waves pass straight through while no walk runs.
  logic walk_busy;

  assign walk_busy = state_q != S_IDLE || done_q;
  assign wave_valid_o = walk_busy ? walk_valid : engine_wave_valid_i;
  assign wave_o = walk_busy ? walk_wave : engine_wave_i;
  assign engine_wave_ready_o = !walk_busy && wave_ready_i;

  // ANSWER WAIT
  // A probe is answered, and a read is done, within the lookup latency of its
  // wave. The margin covers the rewrite pipeline and the done report.
  localparam int unsigned ANSWER_CYCLES = lookup_latency(CFG) + CFG.frame_len;
  localparam int unsigned ANSWER_W = $clog2(ANSWER_CYCLES + 1);

  logic [ANSWER_W-1:0] answer_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answer_wait_q <= '0;
    end else if (!capture_live_q) begin
      answer_wait_q <= '0;
    end else if (answer_wait_q != ANSWER_W'(ANSWER_CYCLES)) begin
      answer_wait_q <= answer_wait_q + 1'b1;
    end
  end

  logic unused_ok;
  assign unused_ok = ^{rsp[0].valid, rsp[0].wave, rsp[0].root_valid, rsp[0].cand_valid,
                       rsp[0].cand, rsp[1].valid, rsp[1].wave, rsp[1].root_valid,
                       rsp[1].cand_valid, rsp[1].cand, view_root.ptr, req_q.frames,
                       start_code_q};

  // ASSERTIONS
  // Lint reads the reset in disable iff as a synchronous use of rst_n.
  // verilator lint_off SYNCASYNCNET
`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_valid_i && !walk_ready_o |=> walk_valid_i && $stable(
      walk_i
  ))
  else $error("hem_range_walk: walk request withdrawn or changed before it was accepted");

  assert property (@(posedge clk) disable iff (!rst_n) walk_valid_i |-> !engine_wave_valid_i)
  else $error("hem_range_walk: walk offered with an engine wave pending");

  assert property (@(posedge clk) disable iff (!rst_n) walk_busy |-> !engine_wave_ready_o)
  else $error("hem_range_walk: engine wave taken during a walk");

  assert property (@(posedge clk) disable iff (!rst_n)
      walk_valid && !wave_ready_i |=> walk_valid && $stable(
      walk_wave
  ))
  else $error("hem_range_walk: walk wave changed before it was accepted");

  assert property (@(posedge clk) disable iff (!rst_n) walk_done_o |-> mine_q == '0)
  else $error("hem_range_walk: walk done with a wave in flight");

  assert property (@(posedge clk) disable iff (!rst_n)
      walk_done_o && !walk_rsp_o.finished && !walk_rsp_o.error |->
      walk_rsp_o.next_key >= req_q.from)
  else $error("hem_range_walk: chunk ended before its start");

  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == S_NEXT && chunk_end && !sep_beyond && sep_addr_q == req_q.from |->
      hint_store || !hint_room_q)
  else $error("hem_range_walk: chunk on its start address not kept in the resume table");

  assert property (@(posedge clk) disable iff (!rst_n) hint_store |-> sep_code_q > start_code_q)
  else $error("hem_range_walk: chunk ended without progress");

  assert property (@(posedge clk) disable iff (!rst_n)
      capture_live_q |-> answer_wait_q != ANSWER_W'(ANSWER_CYCLES))
  else $error("hem_range_walk: probe or read answer not seen in time");

  // An answer that comes after its path was judged clean carries no error.
  logic [    LANES-1:0] early_q;
  logic [WAVE_ID_W-1:0] early_id_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      early_q <= '0;
    end else if (state_q == S_CAPTURE && captured) begin
      early_q    <= probed_q & ~rsp_seen;
      early_id_q <= probe_id_q;
    end else begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        if (probe_rsp_i[lane].valid && probe_rsp_i[lane].wave == early_id_q) begin
          early_q[lane] <= 1'b0;
        end
      end
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_early
    assert property (@(posedge clk) disable iff (!rst_n)
        early_q[lane] && probe_rsp_i[lane].valid && probe_rsp_i[lane].wave == early_id_q |->
        !probe_rsp_i[lane].error)
    else $error("hem_range_walk: error in the answer of a path judged clean");
  end

  assert property (@(posedge clk) disable iff (!rst_n) wave_accept |-> !mine_q[wave_id_i])
  else $error("hem_range_walk: wave id reused while its wave is in flight");
`endif
  // verilator lint_on SYNCASYNCNET

endmodule
