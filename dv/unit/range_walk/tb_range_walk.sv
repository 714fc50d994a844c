// Unit testbench of the range rewriter against behavioural lanes and level memories.
// The models compare packed fields with int counters and indices, so zero
// extension and sign changes are intended, and the tap buses are cleared
// whole although they are wider than the replication limit.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off WIDTHCONCAT */
module tb;
  import hem_pkg::*;

`ifdef TB_CFG_PROOF
  localparam hem_cfg_t CFG = HEM_CFG_PROOF;
`else
  localparam hem_cfg_t CFG = HEM_CFG_REDUCED;
`endif
  localparam int SLOT_W = $clog2(CFG.frame_len);
  localparam int DONE = off_stage(CFG.stages);
  localparam int LEAF = CFG.stages - 1;
  localparam int NODE_SPACE = 1 << PTR_W;
  localparam longint MAX_CYCLES = 4_000_000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #5 clk = ~clk;

  // CHECK COUNTS
  int passed = 0;
  int failed = 0;
  string case_label = "setup";
  longint cycle = 0;

  function automatic void check(bit ok, string text);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("ERROR @%0d [%s] %s", cycle, case_label, text);
      if (failed >= 20) begin
        $display("%0d passed, %0d failed", passed, failed);
        $fatal(1, "range walk testbench: too many failures");
      end
    end
  endfunction

  // FRAME AND WAVE IDS
  logic [SLOT_W-1:0] slot = '0;
  logic [WAVE_ID_W-1:0] wave_id = '0;
  int deny_percent = 0;  // slots the model gives to another source
  logic wave_ready = 1'b0;

  // DUT
  logic [CHUNK_W-1:0] chunk_frames = CHUNK_W'(16);
  logic others_waiting = 1'b0;
  logic walk_valid = 1'b0;
  logic walk_ready;
  hem_walk_req_t walk_req = '0;
  logic walk_done;
  logic wave_soon;  // read by the hint check only
  hem_walk_rsp_t walk_rsp;
  logic engine_wave_valid = 1'b0;
  logic engine_wave_ready;
  hem_wave_t engine_wave = '0;
  logic wave_valid;
  hem_wave_t wave;
  logic walk_busy;
  logic walk_wave_valid;
  logic walk_wave_soon;
  logic walk_wave_soon_unless_wait;
  hem_wave_t walk_wave;
  logic wave_done = 1'b0;
  logic [WAVE_ID_W-1:0] wave_done_id = '0;
  hem_tap_root_t [1:0] tap_root = '0;
  hem_tap_node_t [1:0][1:0][MAX_STAGES-1:0] tap_node = '0;
  hem_probe_rsp_t [1:0] probe_rsp = '0;
  hem_ecc_event_t [1:0] ecc_event;

  hem_range_walk #(
      .CFG(CFG)
  ) dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .slot_i                 (slot),
      .chunk_frames_i         (chunk_frames),
      .others_wait_i          (others_waiting),
      .walk_valid_i           (walk_valid),
      .walk_ready_o           (walk_ready),
      .walk_i                 (walk_req),
      .walk_done_o            (walk_done),
      .walk_rsp_o             (walk_rsp),
      .busy_o                 (walk_busy),
      .wave_valid_o           (walk_wave_valid),
      .wave_soon_o            (walk_wave_soon),
      .wave_soon_unless_wait_o(walk_wave_soon_unless_wait),
      .wave_ready_i           (wave_ready),
      .wave_o                 (walk_wave),
      .wave_id_i              (wave_id),
      .wave_done_i            (wave_done),
      .wave_done_id_i         (wave_done_id),
      .tap_root_i             (tap_root),
      .tap_node_i             (tap_node),
      .probe_rsp_i            (probe_rsp),
      .ecc_event_o            (ecc_event)
  );

  // WAVE SELECT
  // The top's select between the engine's waves and the walk's.
  assign wave_valid = walk_busy ? walk_wave_valid : engine_wave_valid;
  assign wave_soon = walk_busy ? walk_wave_soon || (walk_wave_valid && !wave_ready)
      || (walk_wave_soon_unless_wait && !others_waiting) : engine_wave_valid;
  assign wave = walk_busy ? walk_wave : engine_wave;
  assign engine_wave_ready = !walk_busy && wave_ready;

  // ERROR EVENTS
  // Copies of the word that stopped a walk, as the walk reports them.
  hem_ecc_event_t events_seen[$];

  always @(posedge clk) begin
    if (rst_n) begin
      for (int copy = 0; copy < 2; copy++) begin
        if (ecc_event[copy].valid) events_seen.push_back(ecc_event[copy]);
      end
    end
  end

  // LEVEL MEMORIES
  // Both replicas hold the same words. A word marked bad in a replica reads
  // as uncorrectable there until a write repairs both.
  hem_node_t node_mem[int];
  hem_node_t expect_mem[int];
  hem_root_t root_mem[int];
  bit bad_word[2][int];
  int next_ptr[2][MAX_STAGES];
  int writes = 0;
  int redundant_writes = 0;
  int leaf_reads = 0;
  int mnt_reads = 0;
  int walk_frames = 0;

  function automatic int node_index(logic family, int stage, int ptr);
    return (int'(family) * MAX_STAGES + stage) * NODE_SPACE + ptr;
  endfunction

  function automatic int root_index(logic family, int vrf);
    return (int'(family) << VRF_W) | vrf;
  endfunction

  // Stage of a level memory's node class.
  function automatic int class_stage(logic [CLASS_W-1:0] source);
    return int'(source) % MAX_STAGES;
  endfunction

  function automatic hem_node_t read_node(int index);
    return node_mem.exists(index) ? node_mem[index] : '0;
  endfunction

  // WAVES IN FLIGHT
  typedef struct {
    longint accept;
    logic [WAVE_ID_W-1:0] id;
    bit walk;  // from the DUT, else another source's bubble
    hem_wave_t wave;
    bit live[2];
    logic [STAGE_W-1:0] root_stage[2];
    logic [PTR_W-1:0] ptr[2];
    bit root_valid[2];
    bit error[2];
    bit cand_valid[2];
    hem_value_t cand[2];
    int noise_stage;
    hem_tap_node_t held_tap[2];  // node tap shown one cycle after the read
    int held_stage[2];
  } flight_t;

  flight_t flights[$];

  int unsigned walk_waves = 0;

  function automatic logic [ADDR_W-1:0] tree_key(logic family, logic [KEY_W-1:0] key);
    return family ? ADDR_W'(key[KEY_W-1-:CFG.key_w6]) : ADDR_W'(key[CFG.key_w4-1:0]);
  endfunction

  // Applies the events of every wave in flight due at this cycle's offset,
  // and drives the taps and responses for the next cycle.
  task automatic model_step();
    hem_tap_root_t [1:0] next_root;
    hem_tap_node_t [1:0][1:0][MAX_STAGES-1:0] next_node;
    hem_probe_rsp_t [1:0] next_rsp;
    logic next_done;
    logic [WAVE_ID_W-1:0] next_done_id;
    next_root = '0;
    next_node = '0;
    next_rsp = '0;
    next_done = 1'b0;
    next_done_id = '0;

    foreach (flights[f]) begin
      int phase;
      phase = int'(cycle - flights[f].accept);
      if (!flights[f].walk) begin
        // Another source's bubble: a read tap on both lanes with its own id.
        if (phase == off_stage(flights[f].noise_stage) + 2) begin
          for (int lane = 0; lane < 2; lane++) begin
            next_node[lane][0][flights[f].noise_stage] = '{
                valid: 1'b1,
                wave: flights[f].id,
                ecc: ECC_CLEAN,
                ptr: PTR_W'($urandom),
                node: '0
            };
          end
        end
      end else begin
        hem_wave_t w;
        w = flights[f].wave;
        // Writes meet their memory at the stage offset.
        for (int op = 0; op < WAVE_WRITES; op++) begin
          if (w.ops[op].valid && w.ops[op].op == MNT_WRITE && w.ops[op].target == TGT_NODE
              && phase == off_stage(w.ops[op].stage)) begin
            int index;
            index = node_index(w.ops[op].family, w.ops[op].stage, w.ops[op].addr);
            writes++;
            if (read_node(index) == w.ops[op].node) begin
              redundant_writes++;
            end
            node_mem[index] = w.ops[op].node;
            bad_word[0].delete(index);
            bad_word[1].delete(index);
          end
        end
        // A read shows each replica's word on its own lane.
        for (int op = 0; op < WAVE_WRITES; op++) begin
          if (w.ops[op].valid && w.ops[op].op == MNT_READ && w.ops[op].target == TGT_NODE
              && phase == off_stage(w.ops[op].stage)) begin
            int index;
            index = node_index(w.ops[op].family, w.ops[op].stage, w.ops[op].addr);
            mnt_reads++;
            for (int lane = 0; lane < 2; lane++) begin
              hem_node_t word;
              word = read_node(index);
              if (bad_word[lane].exists(index)) word.entries[0].addr = ~word.entries[0].addr;
              flights[f].held_stage[lane] = w.ops[op].stage;
              flights[f].held_tap[lane] = '{
                  valid: 1'b1,
                  wave: flights[f].id,
                  ecc: bad_word[lane].exists(index) ? ECC_UNCORRECTABLE : ECC_CLEAN,
                  ptr: w.ops[op].addr,
                  node: word
              };
            end
          end
        end
        for (int lane = 0; lane < 2; lane++) begin
          if (!w.probe[lane].valid && flights[f].held_tap[lane].valid
              && phase != off_stage(flights[f].held_stage[lane])) begin
            next_node[lane][w.ops[0].family][flights[f].held_stage[lane]] = flights[f].held_tap[lane];
            flights[f].held_tap[lane] = '0;
          end
        end
        // Probes read the root, then one node per stage.
        for (int lane = 0; lane < 2; lane++) begin
          hem_probe_t p;
          p = w.probe[lane];
          if (!p.valid) continue;
          if (phase == OFF_ROOT) begin
            hem_root_t r;
            r = root_mem.exists(root_index(p.family, p.vrf)) ? root_mem[root_index(p.family, p.vrf)]
                : '0;
            flights[f].root_valid[lane] = r.valid;
            flights[f].root_stage[lane] = r.stage;
            flights[f].ptr[lane] = r.ptr;
            flights[f].live[lane] = r.valid;
          end
          if (phase == OFF_ROOT + 1) begin
            hem_root_t r;
            r = root_mem.exists(root_index(p.family, p.vrf)) ? root_mem[root_index(p.family, p.vrf)]
                : '0;
            next_root[lane] = '{valid: 1'b1, wave: flights[f].id, ecc: ECC_CLEAN, root: r};
          end
          if (flights[f].held_tap[lane].valid) begin
            next_node[lane][p.family][flights[f].held_stage[lane]] = flights[f].held_tap[lane];
            flights[f].held_tap[lane] = '0;
          end
          for (int stage = 0; stage < CFG.stages; stage++) begin
            if (phase == off_stage(stage) && flights[f].live[lane]
                && stage >= flights[f].root_stage[lane]) begin
              int index;
              hem_node_t word;
              logic [COUNT_W:0] rank;
              index = node_index(p.family, stage, flights[f].ptr[lane]);
              word = read_node(index);
              if (stage == LEAF) leaf_reads++;
              if (bad_word[lane].exists(index)) begin
                hem_node_t garbage;
                garbage = word;
                garbage.entries[0].addr = ~garbage.entries[0].addr;
                flights[f].held_stage[lane] = stage;
                flights[f].held_tap[lane] = '{
                    valid: 1'b1,
                    wave: flights[f].id,
                    ecc: ECC_UNCORRECTABLE,
                    ptr: flights[f].ptr[lane],
                    node: garbage
                };
                flights[f].live[lane] = 0;
                flights[f].error[lane] = 1;
              end else begin
                flights[f].held_stage[lane] = stage;
                flights[f].held_tap[lane] = '{
                    valid: 1'b1,
                    wave: flights[f].id,
                    ecc: ($urandom_range(9, 0) == 0) ? ECC_CORRECTED : ECC_CLEAN,
                    ptr: flights[f].ptr[lane],
                    node: word
                };
                rank = node_rank(word, tree_key(p.family, p.key), p.code);
                if (rank != 0) begin
                  flights[f].cand_valid[lane] = 1;
                  flights[f].cand[lane] = word.entries[rank-1].value;
                end
                flights[f].ptr[lane] = word.children[rank];
              end
            end
          end
          if (phase == DONE - 1) begin
            next_rsp[lane] = '{
                valid: 1'b1,
                wave: flights[f].id,
                root_valid: flights[f].root_valid[lane],
                cand_valid: flights[f].cand_valid[lane],
                cand: flights[f].cand[lane],
                error: flights[f].error[lane]
            };
          end
        end
      end
      if (phase == DONE - 1) begin
        next_done = 1'b1;
        next_done_id = flights[f].id;
      end
    end

    // What is set at offset n is seen by the DUT at offset n + 1. A node read
    // at its stage offset is on the tap two cycles later, as in a level
    // stage, and the root three cycles after acceptance. The probe answer and
    // the wave done come at the wave's end.
    tap_root <= next_root;
    tap_node <= next_node;
    probe_rsp <= next_rsp;
    wave_done <= next_done;
    wave_done_id <= next_done_id;

    while (flights.size() > 0 && cycle - flights[0].accept >= DONE) begin
      void'(flights.pop_front());
    end
  endtask

  // CLOCKED MODEL
  // Every slot-0 bubble takes a new id. A denied slot goes to another source.
  logic engine_phase = 1'b0;  // engine waves pass, nothing is applied

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MAX_CYCLES) begin
      $display("ERROR @%0d watchdog", cycle);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "range walk testbench: watchdog");
    end
    if (rst_n) begin
      if (slot == '0) begin
        flight_t fl;
        fl = '{
            accept: cycle,
            id: wave_id,
            walk: 1'b0,
            wave: wave,
            live: '{0, 0},
            root_stage: '{0, 0},
            ptr: '{0, 0},
            root_valid: '{0, 0},
            error: '{0, 0},
            cand_valid: '{0, 0},
            cand: '{'0, '0},
            noise_stage: $urandom_range(CFG.stages - 1, 0),
            held_tap: '{'0, '0},
            held_stage: '{0, 0}
        };
        if (wave_valid && wave_ready) begin
          fl.walk = !engine_phase;
          if (!engine_phase) walk_waves++;
          if (!engine_phase && (wave.ops[0].valid && wave.ops[0].op == MNT_READ
              || wave.probe[1].valid && wave.probe[1].key == wave.probe[0].key)) begin
            recovery_waves++;
          end
          if (!engine_phase && wave.probe[0].valid) begin
            logic [ADDR_W-1:0] key;
            key = tree_key(walk_req.family, wave.probe[0].key);
            if (int'(walk_req.frames) + frame_count >= int'(chunk_frames)
                && key != last_probe_key) begin
              late_probes++;
            end
            if (key != last_probe_key) chunk_paths++;
            last_probe_key = key;
          end
          if (engine_phase) fl.noise_stage = 0;
          flights.push_back(fl);
        end else if (!wave_ready) begin
          flights.push_back(fl);
        end
        wave_id <= wave_id + 1'b1;
      end
      model_step();
      slot <= (slot == SLOT_W'(CFG.frame_len - 1)) ? '0 : slot + 1'b1;
      wave_ready <= (slot == SLOT_W'(CFG.frame_len - 1))
          && ($urandom_range(99, 0) >= deny_percent);
    end
  end

  // HINT CHECK
  // A walk wave is offered only after the hint in the cycle before.
  logic hint_missing_q = 1'b0;

  always @(posedge clk) begin
    if (rst_n && hint_missing_q) begin
      check(!walk_wave_valid, "walk wave offered without the hint a cycle before");
    end
    hint_missing_q <= rst_n && walk_busy && !wave_soon;
  end

  // IDLE CHECK
  // While no walk runs the DUT leaves the wave port to the engine.
  always @(posedge clk) begin
    if (rst_n && engine_phase) begin
      check(!walk_busy && wave_valid == engine_wave_valid && wave == engine_wave
            && engine_wave_ready == wave_ready, "engine wave not passed through");
    end
  end

  // State codes of the DUT, by value because Verilator faults on a
  // hierarchical reference to an enum constant.
  localparam int DUT_S_NEXT = 6;
  localparam int DUT_S_RESUME = 11;

  // SECOND PROBE
  // A lane 0 probe of a separator in a parent of the leaves takes lane 1 to
  // the parent's next separator in the same wave. Only separators up to the
  // walk's end are checked. The first probe of a chunk is checked only when
  // its cursor came from the resume table, because a chunk that starts at
  // {from, 0} has read no parent yet and cannot know the next separator.
  int second_checked = 0;
  int resumed_checked = 0;  // of them the first probe of a resumed chunk
  bit chunk_first = 0;  // no probe of this chunk offered yet
  bit chunk_resumed = 0;  // cursor taken from the resume table

  always @(posedge clk) begin
    if (walk_valid && walk_ready) begin
      chunk_first   = 1;
      chunk_resumed = 0;
    end
    if (rst_n && int'(dut.state_q) == DUT_S_RESUME) chunk_resumed = dut.hint_resume;
    if (rst_n && slot == '0 && wave_valid && wave_ready && !engine_phase
        && wave.probe[0].valid && !(wave.ops[0].valid && wave.ops[0].op == MNT_READ)
        && !(wave.probe[1].valid && wave.probe[1].key == wave.probe[0].key)
        && (!chunk_first || chunk_resumed)) begin
      logic [ADDR_W-1:0] key;
      key = tree_key(walk_req.family, wave.probe[0].key);
      foreach (target_nodes[index]) begin
        hem_node_t parent;
        if ((index / NODE_SPACE) % MAX_STAGES != LEAF - 1) continue;
        if ((index / NODE_SPACE) / MAX_STAGES != int'(walk_req.family)) continue;
        parent = read_node(index);
        for (int i = 0; i + 1 < int'(parent.count); i++) begin
          hem_entry_t following;
          if (parent.entries[i].addr != key || parent.entries[i].code != wave.probe[0].code) continue;
          following = parent.entries[i+1];
          if (following.addr > walk_req.to) continue;
          second_checked++;
          if (chunk_first) resumed_checked++;
          check(wave.probe[1].valid && tree_key(walk_req.family, wave.probe[1].key) == following.addr
                && wave.probe[1].code == following.code, $sformatf(
                "probe of separator %0h/%0d without lane 1 at the next separator %0h/%0d",
                key, wave.probe[0].code, following.addr, following.code));
        end
      end
    end
    if (rst_n && slot == '0 && wave_valid && wave_ready && !engine_phase
        && wave.probe[0].valid) begin
      chunk_first = 0;
    end
  end

  // FRAME COUNT
  // Once the count reaches B, a chunk may take at most one more path: the one
  // it had already chosen. The retry of a path does not count. Its frames may
  // pass B by at most CHUNK_OVER, plus RECOVERY_FRAMES for each retry probe
  // and maintenance read, plus every frame given to another source. Neither
  // bound holds for a chunk that found the resume table full.
  localparam int CHUNK_OVER = CFG.stages + 4;
  localparam int RECOVERY_FRAMES = 4;

  bit in_walk = 0;
  int frame_count = 0;
  int late_probes = 0;
  int chunk_paths = 0;  // distinct lane 0 probe keys of the chunk
  bit waiting_seen = 0;  // another partition waited during the chunk
  bit waiting_all = 0;  // and in every cycle of it
  int recovery_waves = 0;
  int denied_frames = 0;
  int max_over = 0;
  int max_over_full = 0;  // with the resume table full
  logic [ADDR_W-1:0] last_probe_key = '0;

  int waiting_chunks = 0;  // chunks with another partition waiting throughout
  int table_stops = 0;  // chunks that kept their cursor in the resume table
  int table_resumes = 0;
  int table_full = 0;  // chunks that went on past their start address
  bit chunk_past_start = 0;

  always @(posedge clk) begin
    if (rst_n && dut.hint_store) table_stops++;
    if (rst_n && int'(dut.state_q) == DUT_S_NEXT && dut.chunk_end && !dut.sep_beyond
        && dut.sep_addr_q == dut.req_q.from && !dut.hint_room) begin
      table_full++;
      chunk_past_start = 1;
    end
    if (rst_n && int'(dut.state_q) == DUT_S_RESUME && dut.hint_hit
        && dut.hint_addr == dut.req_q.from) begin
      table_resumes++;
    end
  end

  always @(posedge clk) begin
    if (walk_valid && walk_ready) begin
      in_walk <= 1;
      frame_count <= 0;
      late_probes = 0;
      chunk_paths = 0;
      waiting_seen = others_waiting;
      waiting_all = others_waiting;
      recovery_waves = 0;
      denied_frames = 0;
      chunk_past_start = 0;
      last_probe_key = '1;
    end else if (in_walk) begin
      if (walk_done) begin
        in_walk <= 0;
      end else begin
        if (others_waiting) waiting_seen = 1;
        else waiting_all = 0;
        if (slot == '0) begin
          frame_count <= frame_count + 1;
          if (!wave_ready) denied_frames++;
        end
      end
    end
    if (in_walk) begin
      check(walk_busy && !engine_wave_ready, "engine wave ready during a walk");
    end
  end

  // TREE BUILDER
  // A random shape first, then sorted {addr, code} keys filled in order.
  typedef struct {
    int index;
    int slot;
  } place_t;

  place_t places[$];
  int tree_nodes[$];
  int target_nodes[int];  // words of the walked tree

  function automatic int make_node(logic family, int stage, int max_inner);
    int ptr;
    int index;
    int entries;
    hem_node_t word;
    ptr = next_ptr[family][stage]++;
    check(ptr < int'(depth(CFG, family, stage)), "testbench tree exceeds a class depth");
    index = node_index(family, stage, ptr);
    word = '0;
    if (stage == LEAF) begin
      entries = $urandom_range(max_entries(CFG, family), 1);
      word.count = COUNT_W'(entries);
      node_mem[index] = word;
      tree_nodes.push_back(index);
      for (int i = 0; i < entries; i++) places.push_back('{index, i});
    end else begin
      int limit;
      limit = max_inner < int'(max_entries(CFG, family)) ? max_inner : max_entries(CFG, family);
      entries = $urandom_range(limit, 1);
      word.count = COUNT_W'(entries);
      node_mem[index] = word;
      tree_nodes.push_back(index);
      for (int i = 0; i <= entries; i++) begin
        int child;
        child = make_node(family, stage + 1, max_inner);
        word = node_mem[index];
        word.children[i] = PTR_W'(child);
        node_mem[index] = word;
        if (i < entries) places.push_back('{index, i});
      end
    end
    return ptr;
  endfunction

  function automatic int width_of(logic family);
    return key_width(CFG, family);
  endfunction

  function automatic logic [ADDR_W-1:0] all_ones(logic family);
    return {ADDR_W{1'b1}} >> (ADDR_W - width_of(family));
  endfunction

  function automatic hem_value_t random_value(logic family, int near);
    int length;
    length = near + $urandom_range(4, 0) - 2;
    if (length < 0 || $urandom_range(7, 0) == 0) length = 0;
    if (length > width_of(family)) length = width_of(family);
    return '{len: CODE_W'(length), next_hop: NH_W'($urandom)};
  endfunction

  // Builds a tree of the given height for one VRF and returns its sorted
  // addresses. With top set the keys end at the all-ones address.
  task automatic build_tree(logic family, int vrf, int height, int max_inner, bit top, int near,
                            output logic [ADDR_W-1:0] addrs[$]);
    int root_ptr;
    int root_stage;
    logic [ADDR_W-1:0] addr;
    int code;
    int total;
    int max_gap;
    places.delete();
    addrs.delete();
    root_stage = CFG.stages - height;
    root_ptr = make_node(family, root_stage, max_inner);
    root_mem[root_index(family, vrf)] = '{
        valid: 1'b1,
        stage: STAGE_W'(root_stage),
        ptr: PTR_W'(root_ptr)
    };
    total = places.size();
    max_gap = 4;
    if (top) begin
      addr = all_ones(family) - ADDR_W'(total * max_gap);
    end else begin
      addr = ADDR_W'({$urandom, $urandom}) & (all_ones(family) >> 2);
    end
    code = $urandom_range(width_of(family), 0);
    for (int i = 0; i < total; i++) begin
      hem_node_t word;
      word = node_mem[places[i].index];
      word.entries[places[i].slot] = '{
          addr: addr,
          code: CODE_W'(code),
          value: random_value(family, near),
          aux: random_value(family, near)
      };
      node_mem[places[i].index] = word;
      addrs.push_back(addr);
      if (code < width_of(family) && $urandom_range(2, 0) == 0) begin
        code = code + $urandom_range(3, 1);
        if (code > width_of(family)) code = width_of(family);
      end else begin
        addr = addr + ADDR_W'($urandom_range(max_gap, 1));
        code = $urandom_range(width_of(family), 0);
      end
    end
    // The last key of a top tree sits at the all-ones address.
    if (top) begin
      hem_node_t word;
      word = node_mem[places[total-1].index];
      if (word.entries[places[total-1].slot].addr < all_ones(family)) begin
        word.entries[places[total-1].slot].addr = all_ones(family);
        word.entries[places[total-1].slot].code = CODE_W'(width_of(family));
        node_mem[places[total-1].index] = word;
        addrs[total-1] = all_ones(family);
      end
    end
  endtask

  task automatic clear_tables();
    node_mem.delete();
    root_mem.delete();
    bad_word[0].delete();
    bad_word[1].delete();
    tree_nodes.delete();
    for (int family = 0; family < 2; family++) begin
      for (int stage = 0; stage < MAX_STAGES; stage++) begin
        next_ptr[family][stage] = $urandom_range(3, 0);
      end
    end
  endtask

  // REFERENCE RULE
  function automatic bit length_hit(logic [CODE_W-1:0] length, bit below, logic [CODE_W-1:0] len);
    return below ? length < len : length == len;
  endfunction

  function automatic hem_node_t reference_rewrite(hem_node_t word, hem_walk_req_t req);
    for (int i = 0; i < int'(word.count); i++) begin
      if (word.entries[i].addr >= req.from && word.entries[i].addr <= req.to) begin
        if (length_hit(word.entries[i].value.len, req.below, req.len)) begin
          word.entries[i].value = req.value;
        end
        if (word.entries[i].code != 0 && word.entries[i].code > req.len
            && length_hit(word.entries[i].aux.len, req.below, req.len)) begin
          word.entries[i].aux = req.value;
        end
      end
    end
    return word;
  endfunction

  function automatic void expect_walk(hem_walk_req_t req);
    foreach (expect_mem[index]) begin
      int family;
      family = index / (MAX_STAGES * NODE_SPACE);
      if (family == int'(req.family) && in_vrf_tree(index)) begin
        expect_mem[index] = reference_rewrite(expect_mem[index], req);
      end
    end
  endfunction

  function automatic bit in_vrf_tree(int index);
    return target_nodes.exists(index);
  endfunction

  // Every word of both trees equals the reference.
  function automatic void check_tables(string what);
    int bad;
    bad = 0;
    foreach (expect_mem[index]) begin
      if (read_node(index) != expect_mem[index]) begin
        if (bad < 3) begin
          $display("  word %0d: stage %0d ptr %0d differs", index,
                   (index / NODE_SPACE) % MAX_STAGES, index % NODE_SPACE);
        end
        bad++;
      end
    end
    check(bad == 0, $sformatf("%s: %0d words differ from the reference", what, bad));
  endfunction

  // The walk is done once its last write wave is taken, not when that wave
  // leaves the pipeline. The tables are compared after every wave it took has
  // passed its memories, which is what a lookup accepted after the done sees.
  task automatic settle_walk();
    bit pending;
    bit late;
    longint done_cycle;
    done_cycle = cycle;
    late = 0;
    do begin
      pending = 0;
      foreach (flights[f]) begin
        if (flights[f].walk) pending = 1;
        if (flights[f].walk && flights[f].accept > done_cycle) late = 1;
      end
      if (pending) @(negedge clk);
    end while (pending);
    check(!late, "walk wave taken after the done");
  endtask

  // WALK DRIVER
  // Runs one walk request and checks its response.
  task automatic run_chunk(hem_walk_req_t req, output hem_walk_rsp_t rsp);
    int wait_cycles;
    @(negedge clk);
    walk_req   = req;
    walk_valid = 1'b1;
    do @(posedge clk); while (!walk_ready);
    @(negedge clk);
    walk_valid = 1'b0;
    wait_cycles = 0;
    while (!walk_done) begin
      @(negedge clk);
      wait_cycles++;
      if (wait_cycles > 200_000) begin
        check(0, "walk never done");
        break;
      end
    end
    rsp = walk_rsp;
    if (rsp.finished || rsp.error) settle_walk();
    walk_frames += int'(rsp.frames) - int'(req.frames);
    check(int'(rsp.frames) == int'(req.frames) + frame_count,
          $sformatf("frames %0d, expected %0d", rsp.frames, int'(req.frames) + frame_count));
    begin
      int over;
      over = int'(rsp.frames) - (int'(chunk_frames) > int'(req.frames) ? int'(chunk_frames)
          : int'(req.frames)) - denied_frames - RECOVERY_FRAMES * recovery_waves;
      if (chunk_past_start) begin
        if (over > max_over_full) max_over_full = over;
      end else begin
        if (over > max_over) max_over = over;
      end
      check(chunk_past_start || over <= CHUNK_OVER, $sformatf(
            "chunk of %0d frames from %0d, B = %0d, %0d denied, %0d recovery waves: %0d over",
            rsp.frames, req.frames, chunk_frames, denied_frames, recovery_waves, over));
    end
    // A chunk with another partition waiting throughout takes one path.
    if (waiting_all && !chunk_past_start) begin
      waiting_chunks++;
      check(chunk_paths == 1, $sformatf("chunk took %0d paths with another partition waiting",
                                        chunk_paths));
    end
    if (!rsp.finished && !rsp.error) begin
      check(waiting_seen || rsp.frames >= chunk_frames, $sformatf(
            "chunk ended at %0d frames, before B = %0d, with no other partition waiting",
            rsp.frames, chunk_frames));
      check(chunk_past_start || late_probes <= 1, $sformatf("chunk took %0d paths after B = %0d frames", late_probes,
                                        chunk_frames));
      check(rsp.next_key >= req.from && rsp.next_key <= req.to,
            $sformatf("chunk cursor %0h outside [%0h, %0h]", rsp.next_key, req.from, req.to));
    end
  endtask

  // Runs a walk in chunks until it finishes or fails.
  task automatic run_walk(hem_walk_req_t req, output hem_walk_rsp_t last, output int chunks,
                          output bit wrote_any);
    hem_walk_rsp_t rsp;
    chunks = 0;
    wrote_any = 0;
    forever begin
      req.frames = FRAMES_W'($urandom_range(2, 0));
      run_chunk(req, rsp);
      chunks++;
      wrote_any |= rsp.wrote;
      if (rsp.finished || rsp.error || chunks > 5000) break;
      req.from = rsp.next_key;
    end
    last = rsp;
    check(chunks <= 5000, "walk did not finish in 5000 chunks");
  endtask


  function automatic hem_walk_req_t random_req(logic family, int vrf, logic [ADDR_W-1:0] addrs[$],
                                               int near);
    hem_walk_req_t req;
    int a;
    int b;
    a = $urandom_range(addrs.size() - 1, 0);
    b = $urandom_range(addrs.size() - 1, 0);
    if (a > b) begin
      int t;
      t = a;
      a = b;
      b = t;
    end
    req = '0;
    req.vrf = VRF_W'(vrf);
    req.family = family;
    req.from = addrs[a] + ADDR_W'(($urandom_range(3, 0) == 0 && addrs[a] != 0) ? -1 : 0);
    req.to = addrs[b] + ADDR_W'(($urandom_range(3, 0) == 0 && addrs[b] != all_ones(family)) ? 1 : 0);
    if ($urandom_range(9, 0) == 0) begin
      req.from = addrs[0];
      req.to = all_ones(family);
    end
    req.below = $urandom_range(1, 0);
    req.len = CODE_W'(near);
    req.value = '{len: req.below ? CODE_W'(near) : CODE_W'($urandom_range(near, 0)),
                  next_hop: NH_W'($urandom)};
    return req;
  endfunction

  // SCENARIOS
  int near_len;

  // Builds the target tree in VRF 1 and a bystander tree in VRF 2.
  task automatic fresh_trees(logic family, int height, int max_inner, bit top,
                             output logic [ADDR_W-1:0] addrs[$]);
    logic [ADDR_W-1:0] other[$];
    clear_tables();
    near_len = $urandom_range(width_of(family), 1);
    build_tree(family, 2, $urandom_range(height, 1), max_inner, 0, near_len, other);
    target_nodes.delete();
    tree_nodes.delete();
    build_tree(family, 1, height, max_inner, top, near_len, addrs);
    foreach (tree_nodes[i]) target_nodes[tree_nodes[i]] = 1;
    expect_mem = node_mem;
  endtask

  task automatic random_walks(int count, logic family, int height, int max_inner, bit top);
    for (int n = 0; n < count; n++) begin
      logic [ADDR_W-1:0] addrs[$];
      hem_walk_req_t req;
      hem_walk_rsp_t rsp;
      int chunks;
      bit wrote_any;
      int writes_before;
      fresh_trees(family, height, max_inner, top, addrs);
      req = random_req(family, 1, addrs, near_len);
      if (top) req.to = all_ones(family);
      chunk_frames = CHUNK_W'($urandom_range(8, 1));
      writes_before = writes;
      redundant_writes = 0;
      run_walk(req, rsp, chunks, wrote_any);
      check(rsp.finished && !rsp.error, "walk did not finish cleanly");
      expect_walk(req);
      check_tables($sformatf("walk %0d [%0h, %0h] below %0d len %0d B %0d, %0d chunks", n,
                             req.from, req.to, req.below, req.len, chunk_frames, chunks));
      check(wrote_any == (writes != writes_before), "wrote flag disagrees with the writes made");
      check(redundant_writes == 0, $sformatf("%0d writes left a word unchanged", redundant_writes));
    end
  endtask

  // Walks over one tree in turn, each range starting at or just after the
  // previous one's end.
  task automatic adjacent_walks(logic family);
    logic [ADDR_W-1:0] addrs[$];
    hem_walk_req_t req;
    hem_walk_rsp_t rsp;
    int chunks;
    bit wrote_any;
    logic [ADDR_W-1:0] start;
    fresh_trees(family, CFG.stages < 3 ? CFG.stages : 3, 3, 0, addrs);
    start = addrs[0];
    for (int n = 0; n < 4; n++) begin
      int pick;
      pick = $urandom_range(addrs.size() - 1, 0);
      req = random_req(family, 1, addrs, near_len);
      req.from = start;
      req.to = addrs[pick] < start ? start : addrs[pick];
      chunk_frames = CHUNK_W'($urandom_range(6, 1));
      redundant_writes = 0;
      run_walk(req, rsp, chunks, wrote_any);
      check(rsp.finished && !rsp.error, "adjacent walk did not finish cleanly");
      expect_walk(req);
      check_tables($sformatf("adjacent walk %0d [%0h, %0h]", n, req.from, req.to));
      check(redundant_writes == 0, "adjacent walk wrote an unchanged word");
      start = (n % 2 == 0 || req.to == all_ones(family)) ? req.to : req.to + 1'b1;
    end
  endtask

  // Walks in more VRFs than the resume table has rows, one chunk each in
  // turn, so that suspended walks share the table.
  task automatic interleaved_walks(logic family);
    localparam int WALKS = CFG.partitions + 1;
    hem_walk_req_t req[WALKS];
    bit done[WALKS];
    int nodes[WALKS][int];
    int chunks;
    int left;
    clear_tables();
    near_len = $urandom_range(width_of(family), 1);
    for (int w = 0; w < WALKS; w++) begin
      logic [ADDR_W-1:0] addrs[$];
      tree_nodes.delete();
      build_tree(family, w + 1, CFG.stages < 2 ? CFG.stages : 2, 3, 0, near_len, addrs);
      foreach (tree_nodes[i]) nodes[w][tree_nodes[i]] = 1;
      req[w] = random_req(family, w + 1, addrs, near_len);
      req[w].from = addrs[0];
      req[w].to = addrs[addrs.size()-1];
      done[w] = 0;
    end
    expect_mem = node_mem;
    for (int w = 0; w < WALKS; w++) begin
      target_nodes = nodes[w];
      expect_walk(req[w]);
    end
    chunk_frames = CHUNK_W'(1);
    chunks = 0;
    left = WALKS;
    while (left > 0 && chunks < 5000) begin
      for (int w = 0; w < WALKS; w++) begin
        hem_walk_rsp_t rsp;
        if (done[w]) continue;
        req[w].frames = '0;
        target_nodes  = nodes[w];
        run_chunk(req[w], rsp);
        chunks++;
        if (rsp.finished || rsp.error) begin
          check(rsp.finished && !rsp.error, "interleaved walk did not finish cleanly");
          done[w] = 1;
          left--;
        end else begin
          req[w].from = rsp.next_key;
        end
      end
    end
    check(left == 0, "interleaved walks did not finish in 5000 chunks");
    check_tables($sformatf("%0d interleaved walks, %0d chunks", WALKS, chunks));
  endtask

  // A word on the walk's first path is bad in one replica or in both.
  task automatic ecc_walks(logic family, bit both);
    for (int n = 0; n < 6; n++) begin
      logic [ADDR_W-1:0] addrs[$];
      hem_walk_req_t req;
      hem_walk_rsp_t rsp;
      int chunks;
      bit wrote_any;
      int victim;
      int lane;
      hem_node_t original[int];
      fresh_trees(family, 2, 3, 0, addrs);
      req = random_req(family, 1, addrs, near_len);
      req.from = addrs[0];
      req.to = addrs[addrs.size()-1];
      chunk_frames = CHUNK_W'(255);
      // The root or the leftmost leaf, which the first probe reads, or the
      // second leaf, which lane 1 reads in a later batch.
      victim = tree_nodes[(n % 3) < tree_nodes.size() ? n % 3 : 0];
      lane = $urandom_range(1, 0);
      bad_word[lane][victim] = 1;
      if (both) bad_word[1-lane][victim] = 1;
      original = node_mem;
      events_seen.delete();
      run_walk(req, rsp, chunks, wrote_any);
      if (both) begin
        hem_node_t rewritten[int];
        check(rsp.error && !rsp.finished, "walk through a word bad in both replicas did not fail");
        check(events_seen.size() == 2, $sformatf("%0d ECC events for a word bad in both replicas",
                                                 events_seen.size()));
        foreach (events_seen[e]) begin
          check(events_seen[e].ecc == ECC_UNCORRECTABLE &&
                node_index(family, class_stage(events_seen[e].source), events_seen[e].word)
                == victim && events_seen[e].source == class_of(family, class_stage(
                events_seen[e].source)), $sformatf(
                "ECC event source %0d word %0d, victim word %0d", events_seen[e].source,
                events_seen[e].word, victim));
        end
        expect_walk(req);
        rewritten = expect_mem;
        foreach (original[index]) begin
          check(read_node(index) == original[index] || read_node(index) == rewritten[index],
                "word neither old nor rewritten after a failed walk");
        end
        check(read_node(victim) == original[victim], "bad word written");
        if (n % 3 != 2) begin
          check(!rsp.wrote, "walk failed on its first path yet reports a write");
          foreach (original[index]) begin
            check(read_node(index) == original[index], "failed walk changed a word");
          end
        end
      end else begin
        check(rsp.finished && !rsp.error, "walk through a word bad in one replica did not finish");
        check(events_seen.size() == 0, "ECC event for a word bad in one replica only");
        expect_walk(req);
        check_tables($sformatf("walk with replica %0d bad at word %0d", lane, victim));
      end
    end
  endtask

  // Two words of the first path are bad, each in a different replica, so
  // neither lane reads the whole path.
  task automatic split_replica_walks(logic family);
    for (int n = 0; n < 2; n++) begin
      logic [ADDR_W-1:0] addrs[$];
      hem_walk_req_t req;
      hem_walk_rsp_t rsp;
      int chunks;
      bit wrote_any;
      int reads_before;
      fresh_trees(family, 2, 3, 0, addrs);
      req = random_req(family, 1, addrs, near_len);
      req.from = addrs[0];
      req.to = addrs[addrs.size()-1];
      chunk_frames = CHUNK_W'(255);
      bad_word[n][tree_nodes[0]] = 1;
      bad_word[1-n][tree_nodes[1]] = 1;
      reads_before = mnt_reads;
      events_seen.delete();
      run_walk(req, rsp, chunks, wrote_any);
      check(rsp.finished && !rsp.error, "walk with bad words in different replicas did not finish");
      check(events_seen.size() == 0, "ECC event for words each bad in one replica");
      check(mnt_reads > reads_before, "no maintenance read for a word missing in both lanes");
      expect_walk(req);
      check_tables($sformatf("walk with replica %0d bad at the root and %0d at the leaf", n, 1 - n));
    end
  endtask

  // A word deeper in the range is bad in both replicas: the walk writes up
  // to it, then stops with an error.
  task automatic ecc_late_walk(logic family);
    logic [ADDR_W-1:0] addrs[$];
    hem_walk_req_t req;
    hem_walk_rsp_t rsp;
    int chunks;
    bit wrote_any;
    int victim;
    hem_node_t after[int];
    fresh_trees(family, 2, 3, 0, addrs);
    req = random_req(family, 1, addrs, near_len);
    req.from = addrs[0];
    req.to = addrs[addrs.size()-1];
    req.below = 1'b1;
    req.len = CODE_W'(width_of(family));
    req.value = '{len: CODE_W'(width_of(family)), next_hop: NH_W'($urandom)};
    chunk_frames = CHUNK_W'(255);
    victim = tree_nodes[tree_nodes.size()-1];
    bad_word[0][victim] = 1;
    bad_word[1][victim] = 1;
    after = expect_mem;
    expect_walk(req);
    events_seen.delete();
    run_walk(req, rsp, chunks, wrote_any);
    check(rsp.error, "late uncorrectable word did not stop the walk");
    check(events_seen.size() == 2 && events_seen[0].word == events_seen[1].word &&
          node_index(family, class_stage(events_seen[0].source), events_seen[0].word) == victim,
          $sformatf("%0d ECC events for the late word", events_seen.size()));
    foreach (after[index]) begin
      check(read_node(index) == after[index] || read_node(index) == expect_mem[index],
            "word neither old nor rewritten after a failed walk");
    end
    check(read_node(victim) == after[victim], "bad word written");
  endtask

  // One long walk in a single chunk over a wide tree, every leaf rewritten
  // or none. Gives the cost of a leaf in frames.
  task automatic rate_walk(logic family, bit rewrite_all, output real per_leaf);
    logic [ADDR_W-1:0] addrs[$];
    hem_walk_req_t req;
    hem_walk_rsp_t rsp;
    int leaves;
    int frames_before;
    int writes_before;
    clear_tables();
    near_len = 2;
    target_nodes.delete();
    tree_nodes.delete();
    build_tree(family, 1, CFG.stages < 2 ? 1 : 2, max_entries(CFG, family), 0, near_len, addrs);
    foreach (tree_nodes[i]) target_nodes[tree_nodes[i]] = 1;
    expect_mem = node_mem;
    leaves = 0;
    foreach (tree_nodes[i]) begin
      if ((tree_nodes[i] / NODE_SPACE) % MAX_STAGES == LEAF) leaves++;
    end
    req = '0;
    req.vrf = VRF_W'(1);
    req.family = family;
    req.from = addrs[0];
    req.to = addrs[addrs.size()-1];
    req.below = rewrite_all;
    req.len = rewrite_all ? CODE_W'(width_of(family)) : CODE_W'(width_of(family) - 1);
    req.value = '{len: req.len, next_hop: NH_W'($urandom)};
    chunk_frames = '1;
    frames_before = walk_frames;
    writes_before = writes;
    run_chunk(req, rsp);
    check(rsp.finished && !rsp.error, "rate walk did not finish in one chunk");
    expect_walk(req);
    check_tables("rate walk");
    per_leaf = real'(walk_frames - frames_before) / real'(leaves);
    $display("%s walk over %0d leaves, %0d writes: %0d frames, %0.2f per leaf",
             family ? "IPv6" : "IPv4", leaves, writes - writes_before,
             walk_frames - frames_before, per_leaf);
  endtask

  int chunks_unused;
  bit wrote_unused;

  // A chunk of B = 255 that starts after a long structural part, with most
  // of its frames given to another source, holds the engine past 255 frames
  // and must return every one of them.
  task automatic long_step_walk(logic family);
    logic [ADDR_W-1:0] addrs[$];
    hem_walk_req_t req;
    hem_walk_req_t first;
    hem_walk_rsp_t rsp;
    clear_tables();
    near_len = 2;
    target_nodes.delete();
    tree_nodes.delete();
    build_tree(family, 1, CFG.stages < 2 ? 1 : 2, max_entries(CFG, family), 0, near_len, addrs);
    foreach (tree_nodes[i]) target_nodes[tree_nodes[i]] = 1;
    expect_mem = node_mem;
    req = '0;
    req.vrf = VRF_W'(1);
    req.family = family;
    req.from = addrs[0];
    req.to = addrs[addrs.size()-1];
    req.below = 1'b1;
    req.len = CODE_W'(width_of(family));
    req.value = '{len: req.len, next_hop: NH_W'($urandom)};
    req.frames = FRAMES_W'(254);
    first = req;
    chunk_frames = CHUNK_W'(255);
    deny_percent = 60;
    run_chunk(req, rsp);
    deny_percent = 0;
    check(int'(req.frames) + frame_count > 255, $sformatf(
          "long step held %0d frames, not past 255", int'(req.frames) + frame_count));
    if (!rsp.finished && !rsp.error) begin
      req.from = rsp.next_key;
      run_walk(req, rsp, chunks_unused, wrote_unused);
    end
    check(rsp.finished && !rsp.error, "long step walk did not finish");
    expect_walk(first);
    check_tables("long step walk");
  endtask

  // A wide tree walked whole, first with another partition waiting, where
  // every chunk takes one path, then with none waiting, where every chunk
  // runs to B. A third pass toggles the waiting input at random.
  bit waiting_random = 0;

  always @(posedge clk) begin
    if (waiting_random && $urandom_range(15, 0) == 0) others_waiting <= !others_waiting;
  end

  task automatic waiting_walks(logic family);
    for (int pass = 0; pass < 3; pass++) begin
      logic [ADDR_W-1:0] addrs[$];
      hem_walk_req_t req;
      hem_walk_rsp_t rsp;
      int chunks;
      bit wrote_any;
      int leaves;
      int waiting_before;
      fresh_trees(family, CFG.stages < 3 ? CFG.stages : 3, max_entries(CFG, family), 0, addrs);
      leaves = 0;
      foreach (target_nodes[index]) begin
        if ((index / NODE_SPACE) % MAX_STAGES == LEAF) leaves++;
      end
      req = random_req(family, 1, addrs, near_len);
      req.from = addrs[0];
      req.to = addrs[addrs.size()-1];
      chunk_frames = CHUNK_W'(pass == 0 ? 255 : 12);
      @(negedge clk);
      others_waiting = pass == 0;
      waiting_random = pass == 2;
      waiting_before = waiting_chunks;
      redundant_writes = 0;
      run_walk(req, rsp, chunks, wrote_any);
      waiting_random = 0;
      @(negedge clk);
      others_waiting = 1'b0;
      check(rsp.finished && !rsp.error, $sformatf("walk of pass %0d did not finish cleanly", pass));
      expect_walk(req);
      check_tables($sformatf("walk over %0d leaves, pass %0d, %0d chunks", leaves, pass, chunks));
      check(redundant_writes == 0, "walk wrote an unchanged word");
      if (pass == 0) begin
        // Lane 1 takes the next leaf in the same batch, so a path may cover
        // two leaves.
        check(2 * chunks >= leaves && waiting_chunks - waiting_before + 1 >= chunks, $sformatf(
              "%0d chunks over %0d leaves, %0d with another partition waiting", chunks, leaves,
              waiting_chunks - waiting_before));
      end
      $display("%s walk over %0d leaves, pass %0d: %0d chunks", family ? "IPv6" : "IPv4", leaves,
               pass, chunks);
    end
  endtask

  // Two partitions walk wide trees in alternating chunks at equal weights.
  // The waiting input follows the scheduler's rule from a credit model in
  // frames: a visit adds one frame to both while neither is positive, a chunk
  // is charged its frames, and the partner waits only while one more visit
  // leaves it positive. After the first round the partner mostly owes for
  // its last chunk, and a chunk that does not end its walk then runs to B
  // rather than stopping after one path.
  task automatic alternating_walks(logic family);
    hem_walk_req_t req[2];
    bit done[2];
    int nodes[2][int];
    int credit[2];
    int chunks[2];
    int short_chunks;
    int owing_chunks;
    int turn;
    clear_tables();
    near_len = $urandom_range(width_of(family), 1);
    for (int w = 0; w < 2; w++) begin
      logic [ADDR_W-1:0] addrs[$];
      tree_nodes.delete();
      build_tree(family, w + 1, CFG.stages < 3 ? CFG.stages : 3, max_entries(CFG, family), 0,
                 near_len, addrs);
      foreach (tree_nodes[i]) nodes[w][tree_nodes[i]] = 1;
      req[w] = random_req(family, w + 1, addrs, near_len);
      req[w].from = addrs[0];
      req[w].to = addrs[addrs.size()-1];
      done[w] = 0;
      credit[w] = 0;
      chunks[w] = 0;
    end
    expect_mem = node_mem;
    for (int w = 0; w < 2; w++) begin
      target_nodes = nodes[w];
      expect_walk(req[w]);
    end
    chunk_frames = CHUNK_W'(12);
    short_chunks = 0;
    owing_chunks = 0;
    turn = 0;
    while (!(done[0] && done[1]) && chunks[0] + chunks[1] < 5000) begin
      hem_walk_rsp_t rsp;
      int other;
      while (!(credit[0] > 0 && !done[0]) && !(credit[1] > 0 && !done[1])) begin
        credit[0]++;
        credit[1]++;
      end
      if (!(credit[turn] > 0 && !done[turn])) turn = 1 - turn;
      other = 1 - turn;
      @(negedge clk);
      others_waiting = !done[other] && credit[other] + 1 > 0;
      req[turn].frames = '0;
      target_nodes = nodes[turn];
      run_chunk(req[turn], rsp);
      chunks[turn]++;
      credit[turn] -= int'(rsp.frames);
      if (!others_waiting) begin
        owing_chunks++;
        if (!rsp.finished && rsp.frames < chunk_frames) short_chunks++;
      end
      if (rsp.finished || rsp.error) begin
        check(rsp.finished && !rsp.error, "alternating walk did not finish cleanly");
        done[turn] = 1;
      end else begin
        req[turn].from = rsp.next_key;
      end
      turn = other;
    end
    @(negedge clk);
    others_waiting = 1'b0;
    check(done[0] && done[1], "alternating walks did not finish in 5000 chunks");
    check(short_chunks == 0, $sformatf("%0d chunks ended before B with the partner owing",
                                       short_chunks));
    check(2 * owing_chunks > chunks[0] + chunks[1], $sformatf(
          "partner owed in only %0d of %0d chunks", owing_chunks, chunks[0] + chunks[1]));
    check_tables($sformatf("alternating walks, %0d and %0d chunks", chunks[0], chunks[1]));
    $display("%s alternating walks: %0d and %0d chunks", family ? "IPv6" : "IPv4", chunks[0],
             chunks[1]);
  endtask

  task automatic empty_walk(logic family);
    hem_walk_req_t req;
    hem_walk_rsp_t rsp;
    int writes_at_start;
    clear_tables();
    expect_mem = node_mem;
    req = '0;
    req.vrf = VRF_W'(3);
    req.family = family;
    req.from = '0;
    req.to = all_ones(family);
    req.len = CODE_W'(1);
    writes_at_start = writes;
    chunk_frames = CHUNK_W'(1);
    run_chunk(req, rsp);
    check(rsp.finished && !rsp.error && !rsp.wrote && writes == writes_at_start,
          "walk of an empty VRF did not finish at once without writes");
  endtask

  // The done cycle of a walk still belongs to the walk.
  task automatic pass_through();
    @(negedge clk);
    engine_phase = 1'b1;
    for (int n = 0; n < 40; n++) begin
      @(negedge clk);
      engine_wave_valid = $urandom_range(1, 0);
      engine_wave = '0;
      engine_wave.probe[0].key = {$urandom, $urandom, $urandom, $urandom};
      engine_wave.ops[0].addr = PTR_W'($urandom);
    end
    @(negedge clk);
    engine_wave_valid = 1'b0;
    engine_wave = '0;
    repeat (DONE + 2) @(negedge clk);
    engine_phase = 1'b0;
  endtask

  // MAIN
  initial begin
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);

    case_label = "pass-through";
    pass_through();

    case_label = "rate";
    for (int family = 0; family < 2; family++) begin
      real per_leaf;
      rate_walk(family[0], 1, per_leaf);
      rate_walk(family[0], 0, per_leaf);
    end

    case_label = "step past 255 frames";
    long_step_walk(FAM_V4);
    long_step_walk(FAM_V6);

    case_label = "empty VRF";
    empty_walk(FAM_V4);
    empty_walk(FAM_V6);

    for (int family = 0; family < 2; family++) begin
      case_label = family ? "IPv6 random" : "IPv4 random";
      deny_percent = 0;
      random_walks(12, family[0], 1, 1, 0);
      random_walks(12, family[0], 2, 4, 0);
      deny_percent = 20;
      random_walks(8, family[0], CFG.stages < 3 ? CFG.stages : 3, 3, 0);
      deny_percent = 0;
      case_label = family ? "IPv6 all-ones end" : "IPv4 all-ones end";
      random_walks(6, family[0], 2, 3, 1);
      case_label = family ? "IPv6 adjacent" : "IPv4 adjacent";
      adjacent_walks(family[0]);
      case_label = family ? "IPv6 other partition waiting" : "IPv4 other partition waiting";
      waiting_walks(family[0]);
      case_label = family ? "IPv6 alternating" : "IPv4 alternating";
      alternating_walks(family[0]);
      case_label = family ? "IPv6 interleaved" : "IPv4 interleaved";
      for (int n = 0; n < 4; n++) interleaved_walks(family[0]);
      case_label = family ? "IPv6 one bad replica" : "IPv4 one bad replica";
      ecc_walks(family[0], 0);
      case_label = family ? "IPv6 both replicas bad" : "IPv4 both replicas bad";
      ecc_walks(family[0], 1);
      case_label = family ? "IPv6 bad in different replicas" : "IPv4 bad in different replicas";
      split_replica_walks(family[0]);
      case_label = family ? "IPv6 late error" : "IPv4 late error";
      ecc_late_walk(family[0]);
      case_label = "pass-through after walks";
      pass_through();
    end

    $display("walk waves %0d, node writes %0d, maintenance reads %0d, leaf reads %0d",
             walk_waves, writes, mnt_reads, leaf_reads);
    $display("frames per leaf read %0.2f", real'(walk_frames) / real'(leaf_reads));
    $display("largest chunk overrun %0d frames, %0d with the resume table full", max_over,
             max_over_full);
    $display("chunks with another partition waiting %0d", waiting_chunks);
    $display("separator probes checked for a second probe %0d, %0d of them resumed",
             second_checked, resumed_checked);
    check(second_checked > 0 && resumed_checked > 0, "no resumed separator probe checked");
    $display("chunks kept in the resume table %0d, resumed from it %0d, %0d %s", table_stops,
             table_resumes, table_full, "went on past their start address with the table full");
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "range walk testbench failed");
    $finish;
  end

endmodule
