// Unit testbench of the scrubber against a model of the sequencer, the two replicas and their taps.
// Testbench code: bookkeeping in clocked blocks is blocking on purpose,
// counters are int and widen narrower fields, the tap array is cleared with
// one wide fill, and records keep fields that only messages use.
/* verilator lint_off BLKSEQ */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHCONCAT */
/* verilator lint_off UNUSEDSIGNAL */
module tb;
  import hem_pkg::*;

  // A small geometry with the stage layout of the shipped builds, so that
  // up to three waves are in flight and a pass stays short.
`ifdef TB_CFG_PROOF
  localparam hem_cfg_t CFG = HEM_CFG_PROOF;
`elsif TB_CFG_REDUCED
  localparam hem_cfg_t CFG = HEM_CFG_REDUCED;
`else
  localparam hem_cfg_t CFG = '{
      key_w4: 32,
      key_w6: 64,
      ovf_key_w: 128,
      fanout4: 16,
      fanout6: 8,
      levels4: 6,
      levels6: 8,
      stages: 8,
      vrfs: 8,
      partitions: 4,
      ovf_entries: 512,
      frame_len: 10,
      queue_depth: 4,
      counter_w: 48,
      ptr_w: 15,
      depth4: {32'd9, 32'd5, 32'd4, 32'd3, 32'd3, 32'd3, 32'd0, 32'd0},
      depth6: {32'd9, 32'd5, 32'd4, 32'd3, 32'd3, 32'd3, 32'd3, 32'd3},
      weight_w: WEIGHT_W,
      frames_w: FRAMES_W
  };
`endif
  localparam int unsigned SLOT_W = $clog2(CFG.frame_len);
  localparam int unsigned WAVE_CYCLES = off_stage(CFG.stages);
  localparam int unsigned PERIOD = 4;  // guaranteed scrubber frame, one in this many
  localparam int unsigned ERRORS = 14;  // words with injected errors per phase
`ifdef TB_CFG_REDUCED
  localparam longint unsigned WATCHDOG = 1200000;  // init and two passes
`else
  localparam longint unsigned WATCHDOG = 400000;
`endif

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  longint unsigned cyc = 0;

  always #5 clk = ~clk;
  always @(posedge clk) cyc <= cyc + 1;

  // CHECK COUNTS
  int passed = 0;
  int failed = 0;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 30) $display("FAIL @%0d: %s", cyc, what);
    end
  endfunction

  // DUT
  logic                                                  init_done = 1'b0;
  logic                                                  enable = 1'b1;
  logic                                                  clear = 1'b0;
  logic             [   SLOT_W-1:0]                      slot;
  logic                                                  scrub_valid;
  logic                                                  scrub_ready;
  hem_wave_t                                             scrub_wave;
  logic             [WAVE_ID_W-1:0]                      wave_id = '0;
  logic                                                  scrub_done;
  logic             [WAVE_ID_W-1:0]                      done_id;
  logic                                                  engine_valid;
  logic                                                  engine_ready;
  hem_wave_t                                             engine_wave;
  hem_tap_root_t    [          1:0]                      tap_root;
  hem_tap_default_t [          1:0]                      tap_default;
  hem_tap_node_t    [          1:0][1:0][MAX_STAGES-1:0] tap_node;
  logic             [          31:0]                     corrected;
  logic             [          31:0]                     uncorrectable;
  logic             [          31:0]                     lost;
  logic             [          31:0]                     dropped;
  logic             [          31:0]                     passes;
  logic             [          31:0]                     pass_frames;
  logic             [          31:0]                     log_word;
  logic                                                  lost_event;

  hem_scrub #(
      .CFG(CFG)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .slot_i         (slot),
      .init_done_i    (init_done),
      .enable_i       (enable),
      .clear_i        (clear),
      .scrub_valid_o  (scrub_valid),
      .scrub_ready_i  (scrub_ready),
      .scrub_wave_o   (scrub_wave),
      .wave_id_i      (wave_id),
      .scrub_done_i   (scrub_done),
      .done_id_i      (done_id),
      .engine_valid_i (engine_valid),
      .engine_ready_i (engine_ready),
      .engine_wave_i  (engine_wave),
      .tap_root_i     (tap_root),
      .tap_default_i  (tap_default),
      .tap_node_i     (tap_node),
      .corrected_o    (corrected),
      .uncorrectable_o(uncorrectable),
      .lost_o         (lost),
      .dropped_o      (dropped),
      .passes_o       (passes),
      .pass_frames_o  (pass_frames),
      .log_o          (log_word),
      .lost_event_o   (lost_event)
  );

  // FRAME
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) slot <= '0;
    else slot <= (slot == SLOT_W'(CFG.frame_len - 1)) ? '0 : slot + 1'b1;
  end

  // WORDS
  // Every scrubbed word has one index in walk order: IPv4 then IPv6 node
  // memories by stage, the root table and then the default table, each
  // with the IPv4 VRFs before the IPv6 VRFs.
  typedef struct packed {
    hem_target_e        target;
    logic               family;
    logic [STAGE_W-1:0] stage;
    logic [PTR_W-1:0]   addr;
  } word_id_t;

  typedef struct {
    word_id_t     id;
    hem_ecc_e     state[2];  // outcome of each replica's next read
    hem_node_t    node;
    hem_root_t    root;
    hem_default_t dflt;
  } word_t;

  word_t words[$];
  int    index_of[word_id_t];

  function automatic hem_node_t random_node();
    hem_node_t node;
    for (int unsigned i = 0; i < $bits(hem_node_t); i += 32) node[i+:32] = $urandom();
    return node;
  endfunction

  function automatic void add_word(hem_target_e target, logic family, int unsigned stage,
                                   int unsigned addr);
    word_t word;
    word.id = '{target: target, family: family, stage: STAGE_W'(stage), addr: PTR_W'(addr)};
    word.state = '{ECC_CLEAN, ECC_CLEAN};
    word.node = random_node();
    word.root = hem_root_t'($urandom());
    word.dflt = hem_default_t'($urandom());
    index_of[word.id] = words.size();
    words.push_back(word);
  endfunction

  // Memories of the walk: node memories with words, the root table and the
  // default table.
  function automatic int unsigned walk_memories();
    int unsigned count = 2;
    for (int f = 0; f < 2; f++) begin
      for (int unsigned s = 0; s < CFG.stages; s++) begin
        if (has_memory(CFG, 1'(f), s) && depth(CFG, 1'(f), s) != 0) count++;
      end
    end
    return count;
  endfunction

  function automatic void build_words();
    for (int f = 0; f < 2; f++) begin
      logic family = (f == 0) ? FAM_V4 : FAM_V6;
      for (int unsigned s = 0; s < CFG.stages; s++) begin
        if (!has_memory(CFG, family, s)) continue;
        for (int unsigned a = 0; a < depth(CFG, family, s); a++) add_word(TGT_NODE, family, s, a);
      end
    end
    for (int t = 0; t < 2; t++) begin
      for (int f = 0; f < 2; f++) begin
        for (int unsigned v = 0; v < CFG.vrfs; v++) begin
          add_word((t == 0) ? TGT_ROOT : TGT_DEFAULT, 1'(f), 0, v);
        end
      end
    end
  endfunction

  function automatic void set_state(int unsigned n, hem_ecc_e replica0, hem_ecc_e replica1);
    words[n].state[0] = replica0;
    words[n].state[1] = replica1;
  endfunction

  function automatic string word_str(word_id_t id);
    return $sformatf("%s family %0d stage %0d addr %0d", id.target.name(), id.family, id.stage,
                     id.addr);
  endfunction

  function automatic word_id_t op_word(hem_wave_op_t op);
    word_id_t id;
    id.target = op.target;
    id.family = (op.target == TGT_NODE || op.target == TGT_ROOT || op.target == TGT_DEFAULT) ?
        op.family : 1'b0;
    id.stage = (op.target == TGT_NODE) ? op.stage : '0;
    id.addr = op.addr;
    return id;
  endfunction

  function automatic int unsigned op_offset(hem_wave_op_t op);
    case (op.target)
      TGT_NODE: return off_stage(op.stage);
      TGT_ROOT: return OFF_ROOT;
      default: return off_default(CFG);
    endcase
  endfunction

  // SEQUENCER MODEL
  // Slot 0 goes to the engine when it offers a wave, else to the scrubber,
  // except in one frame of every PERIOD where the scrubber goes first.
  typedef struct {
    bit              scrub;
    longint unsigned taken;
    logic [WAVE_ID_W-1:0] id;
    hem_wave_t       wave;
  } flight_t;

  flight_t         flights[$];
  int unsigned     frame_count = 0;
  int unsigned     engine_pct = 0;
  bit              engine_reads = 1'b0;  // engine waves also read words
  bit              race_armed = 1'b0;
  int              race_word = -1;  // engine write owed to this word, just read by the scrubber
  bit              race_written_back = 1'b0;  // its write-back was taken before the engine write
  int unsigned     races = 0;
  int unsigned     scrub_reads = 0;
  int unsigned     scrub_writes = 0;
  bit              read_seen[];  // words read since the last pass ended
  longint unsigned frames_since_pass = 0;
  longint unsigned pass_frames_expected = 0;
  int unsigned     lost_events = 0;
  int unsigned     expect_dropped = 0;
  int              watch_word = -1;  // word whose read is awaited
  bit              watch_read = 1'b0;
  bit              pending_valid = 1'b0;  // the engine holds its offer until it is taken
  bit              pending_race = 1'b0;
  hem_wave_t       pending_wave;
  logic            guaranteed_frame;

  function automatic hem_wave_t engine_wave_for(int unsigned n, bit write);
    hem_wave_t wave = '0;
    wave.ops[0].valid = 1'b1;
    wave.ops[0].op = write ? MNT_WRITE : MNT_READ;
    wave.ops[0].target = words[n].id.target;
    wave.ops[0].family = words[n].id.family;
    wave.ops[0].stage = words[n].id.stage;
    wave.ops[0].addr = words[n].id.addr;
    wave.ops[0].node = random_node();
    wave.ops[0].root = hem_root_t'($urandom());
    wave.ops[0].dflt = hem_default_t'($urandom());
    return wave;
  endfunction

  // Random engine waves touch clean words only, so that error counts stay
  // exact.
  always @(negedge clk) begin
    if (rst_n && init_done && slot == '0 && !pending_valid) begin
      if (race_word >= 0) begin
        pending_wave  = engine_wave_for(race_word, 1'b1);
        pending_race  = 1'b1;
        pending_valid = 1'b1;
      end else if ($urandom_range(99) < engine_pct) begin
        automatic int unsigned n;
        do n = $urandom_range(words.size() - 1);
        while (words[n].state[0] != ECC_CLEAN || words[n].state[1] != ECC_CLEAN);
        pending_wave  = engine_wave_for(n, !engine_reads || $urandom_range(1) == 0);
        pending_race  = 1'b0;
        pending_valid = 1'b1;
      end
    end
    engine_valid <= pending_valid && slot == '0;
    engine_wave  <= pending_wave;
  end

  // The scrubber goes first in its guaranteed frame and with a write-back,
  // and a write-back restarts the count to the next guaranteed frame.
  int unsigned scrub_frame = 0;
  logic        scrub_first;

  always_comb begin
    guaranteed_frame = scrub_frame == 0;
    scrub_first = guaranteed_frame || (scrub_wave.ops[0].valid &&
                                       scrub_wave.ops[0].op == MNT_WRITE);
    scrub_ready = rst_n && init_done && slot == '0 && scrub_valid &&
        (!engine_valid || scrub_first);
    engine_ready = rst_n && init_done && slot == '0 && !scrub_ready;
  end

  // An offer stays on the port, unchanged, until it is taken
  bit        offer_held = 1'b0;
  hem_wave_t offer_wave;

  // Taken waves, memory accesses at their offsets, taps one cycle later
  always @(posedge clk) begin
    hem_tap_root_t    [1:0]                 next_root;
    hem_tap_default_t [1:0]                 next_default;
    hem_tap_node_t    [1:0][1:0][MAX_STAGES-1:0] next_node;
    next_root = '0;
    next_default = '0;
    next_node = '0;
    scrub_done <= 1'b0;
    done_id <= '0;

    if (!rst_n) begin
      flights.delete();
    end else begin
      // Memory accesses of this cycle
      foreach (flights[i]) begin
        for (int k = 0; k < WAVE_WRITES; k++) begin
          automatic hem_wave_op_t op = flights[i].wave.ops[k];
          automatic word_id_t id;
          automatic int n;
          if (!op.valid || cyc != flights[i].taken + op_offset(op)) continue;
          id = op_word(op);
          if (!index_of.exists(id)) begin
            check(1'b0, $sformatf("%s wave op on a word outside the walk: %s",
                                  flights[i].scrub ? "scrubber" : "engine", word_str(id)));
            continue;
          end
          n = index_of[id];
          if (op.op == MNT_WRITE) begin
            if (flights[i].scrub) begin
              automatic bit same = (id.target == TGT_NODE) ? op.node == words[n].node :
                  (id.target == TGT_ROOT) ? op.root == words[n].root : op.dflt == words[n].dflt;
              check(same, $sformatf("write-back of %s does not hold the word's contents (%s)",
                                    word_str(id), "stale or wrong copy"));
              check(!(words[n].state[0] == ECC_UNCORRECTABLE &&
                      words[n].state[1] == ECC_UNCORRECTABLE),
                    $sformatf("write-back of %s, lost in both replicas", word_str(id)));
              scrub_writes++;
            end else begin
              words[n].node = op.node;
              words[n].root = op.root;
              words[n].dflt = op.dflt;
            end
            set_state(n, ECC_CLEAN, ECC_CLEAN);
          end else if (op.op == MNT_READ) begin
            for (int l = 0; l < 2; l++) begin
              automatic bit bad = words[n].state[l] == ECC_UNCORRECTABLE;
              automatic hem_node_t node = bad ? random_node() : words[n].node;
              automatic hem_root_t root = bad ? hem_root_t'($urandom()) : words[n].root;
              automatic hem_default_t dflt = bad ? hem_default_t'($urandom()) : words[n].dflt;
              case (id.target)
                TGT_NODE:
                next_node[l][id.family][id.stage] = '{valid: 1'b1, wave: flights[i].id,
                                                       ecc: words[n].state[l], ptr: id.addr,
                                                       node: node};
                TGT_ROOT:
                next_root[l] = '{valid: 1'b1, wave: flights[i].id, ecc: words[n].state[l],
                                 root: root};
                default:
                next_default[l] = '{valid: 1'b1, wave: flights[i].id, ecc: words[n].state[l],
                                    dflt: dflt};
              endcase
            end
          end
        end
      end

      // Waves that have passed the last stage
      while (flights.size() != 0 && cyc + 1 >= flights[0].taken + WAVE_CYCLES) begin
        automatic flight_t done = flights.pop_front();
        if (done.scrub) begin
          scrub_done <= 1'b1;
          done_id <= done.id;
        end
      end

      // Waves taken in this slot-0 cycle
      if (slot == '0 && init_done) begin
        if (scrub_valid && scrub_ready) begin
          automatic hem_wave_op_t op = scrub_wave.ops[0];
          automatic word_id_t id = op_word(op);
          check(scrub_wave.probe[0].valid == 1'b0 && scrub_wave.probe[1].valid == 1'b0 &&
                    scrub_wave.ovf_probe.valid == 1'b0 && !scrub_wave.ops[1].valid &&
                    !scrub_wave.ops[2].valid && op.valid,
                "scrubber wave carries probes or more than one op");
          if (op.op == MNT_READ && index_of.exists(id)) begin
            scrub_reads++;
            if (index_of[id] == watch_word) watch_read = 1'b1;
            read_seen[index_of[id]] = 1'b1;
            if (race_armed && (words[index_of[id]].state[0] != ECC_CLEAN ||
                               words[index_of[id]].state[1] != ECC_CLEAN) &&
                !(words[index_of[id]].state[0] == ECC_UNCORRECTABLE &&
                  words[index_of[id]].state[1] == ECC_UNCORRECTABLE)) begin
              race_word = index_of[id];
              race_written_back = 1'b0;
              race_armed = 1'b0;
            end
          end
          if (op.op == MNT_WRITE && race_word >= 0 && index_of.exists(id) &&
              index_of[id] == race_word) begin
            race_written_back = 1'b1;
          end
          flights.push_back('{scrub: 1'b1, taken: cyc, id: wave_id, wave: scrub_wave});
        end else if (engine_valid && engine_ready) begin
          flights.push_back('{scrub: 1'b0, taken: cyc, id: wave_id, wave: engine_wave});
          // The write-back is dropped only when the engine write came first
          if (pending_race) begin
            races++;
            if (!race_written_back) expect_dropped++;
            race_word = -1;
          end
          pending_valid = 1'b0;
          pending_race  = 1'b0;
        end
        check(flights.size() <= 3, "more than three waves in flight");
        wave_id <= wave_id + 1'b1;
        begin
          automatic int unsigned base = (scrub_valid && scrub_ready && scrub_first &&
                                         !guaranteed_frame) ? 0 : scrub_frame;
          scrub_frame = (base + 1 >= PERIOD) ? 0 : base + 1;
        end
        frame_count++;
        frames_since_pass++;
      end
      if (offer_held) begin
        check(scrub_valid && scrub_wave == offer_wave, "scrubber offer withdrawn or changed");
      end
      offer_held = scrub_valid && !scrub_ready;
      offer_wave = scrub_wave;
    end
    tap_root <= next_root;
    tap_default <= next_default;
    tap_node <= next_node;
  end

  // Pass ends and lost-word pulses
  logic [31:0] passes_before = '0;


  always @(posedge clk) begin
    if (!rst_n) begin
      passes_before = '0;
    end else begin
      if (lost_event) lost_events++;
      if (passes != passes_before && passes == passes_before + 1) begin
        automatic bit all_read = 1'b1;
        foreach (read_seen[n]) if (!read_seen[n]) all_read = 1'b0;
        check(all_read, $sformatf("pass %0d ended with words never read", passes));
        foreach (read_seen[n]) read_seen[n] = 1'b0;
        pass_frames_expected = frames_since_pass;
        frames_since_pass = 0;
      end
      passes_before = passes;
    end
  end

  // ERROR INJECTION
  typedef struct {
    int unsigned n;
    hem_ecc_e    state[2];
  } injected_t;

  injected_t injected[$];

  // Words of the first node memory are left alone, because the walk may
  // already have passed them when the errors are planted.
  function automatic void inject_errors(int unsigned count, ref int unsigned expect_corrected,
                                        ref int unsigned expect_uncorrectable,
                                        ref int unsigned expect_lost,
                                        ref int first_lost);
    int unsigned first_memory = depth(CFG, FAM_V4, first_stage(CFG, FAM_V4));
    injected.delete();
    first_lost = -1;
    for (int unsigned k = 0; k < count; k++) begin
      int unsigned n;
      hem_ecc_e s0;
      hem_ecc_e s1;
      bit taken;
      do begin
        n = $urandom_range(words.size() - 1, first_memory);
        taken = 1'b0;
        foreach (injected[i]) if (injected[i].n == n) taken = 1'b1;
      end while (taken);
      do begin
        s0 = hem_ecc_e'($urandom_range(2));
        s1 = hem_ecc_e'($urandom_range(2));
      end while (s0 == ECC_CLEAN && s1 == ECC_CLEAN);
      // Every combination shows up in the first eight
      if (k < 8) begin
        case (k)
          0: {s0, s1} = {ECC_CORRECTED, ECC_CLEAN};
          1: {s0, s1} = {ECC_CLEAN, ECC_CORRECTED};
          2: {s0, s1} = {ECC_CORRECTED, ECC_CORRECTED};
          3: {s0, s1} = {ECC_UNCORRECTABLE, ECC_CLEAN};
          4: {s0, s1} = {ECC_CLEAN, ECC_UNCORRECTABLE};
          5: {s0, s1} = {ECC_UNCORRECTABLE, ECC_CORRECTED};
          6: {s0, s1} = {ECC_CORRECTED, ECC_UNCORRECTABLE};
          default: {s0, s1} = {ECC_UNCORRECTABLE, ECC_UNCORRECTABLE};
        endcase
      end
      set_state(n, s0, s1);
      injected.push_back('{n: n, state: '{s0, s1}});
      expect_corrected += (s0 == ECC_CORRECTED) + (s1 == ECC_CORRECTED);
      expect_uncorrectable += (s0 == ECC_UNCORRECTABLE) + (s1 == ECC_UNCORRECTABLE);
      if (s0 == ECC_UNCORRECTABLE && s1 == ECC_UNCORRECTABLE) begin
        expect_lost++;
        if (first_lost < 0 || n < first_lost) first_lost = n;
      end
    end
  endfunction

  function automatic logic [31:0] log_of(int n);
    word_id_t id = words[n].id;
    logic [31:0] value = '0;
    value[31] = 1'b1;
    value[25:24] = (id.target == TGT_NODE) ? 2'd0 : (id.target == TGT_ROOT) ? 2'd1 : 2'd2;
    value[23] = id.family;
    value[22:20] = (id.target == TGT_NODE) ? id.stage : 3'd0;
    value[16:0] = 17'(id.addr);
    return value;
  endfunction

  // PHASES
  int unsigned expect_corrected = 0;
  int unsigned expect_uncorrectable = 0;
  int unsigned expect_lost = 0;
  int          first_lost = -1;
  int          log_first = -1;  // first lost word since the last clear

  task automatic wait_pass();
    logic [31:0] start = passes;
    longint unsigned began = cyc;
    while (passes == start) begin
      @(posedge clk);
      if (cyc - began > 40 * words.size() * CFG.frame_len) begin
        check(1'b0, $sformatf("no pass ended in %0d cycles", cyc - began));
        return;
      end
    end
  endtask

  // Stops new reads at the start of a pass, with the engine quiet, and
  // waits for every wave to leave, so that errors can be planted away from
  // the walk and from engine writes.
  task automatic pause_at_pass_end();
    int unsigned saved_pct = engine_pct;
    engine_pct = 0;
    wait_pass();
    @(negedge clk);
    enable = 1'b0;
    while (pending_valid || flights.size() != 0) @(posedge clk);
    repeat (2 * CFG.frame_len) @(posedge clk);
    @(negedge clk);
    engine_pct = saved_pct;
  endtask

  function automatic void check_counts(string when);
    logic [31:0] expect_log = '0;
    if (expect_lost != 0) begin
      expect_log = log_of(log_first);
      expect_log[30] = expect_lost > 1;
    end
    check(corrected == expect_corrected && uncorrectable == expect_uncorrectable &&
              lost == expect_lost && dropped == expect_dropped,
          $sformatf(
          "%s: corrected %0d uncorrectable %0d lost %0d dropped %0d, expected %0d %0d %0d %0d",
          when,
          corrected,
          uncorrectable,
          lost,
          dropped,
          expect_corrected,
          expect_uncorrectable,
          expect_lost,
          expect_dropped
          ));
    check(lost_events == expect_lost, $sformatf("%s: %0d lost pulses, expected %0d", when,
                                                lost_events, expect_lost));
    check(log_word == expect_log, $sformatf("%s: SCRUB_LOG 0x%08h, expected 0x%08h", when,
                                            log_word, expect_log));
  endfunction

  // Every planted word with a good copy is repaired with its own contents
  function automatic void check_repaired(string when);
    foreach (injected[i]) begin
      int unsigned n = injected[i].n;
      bit lost_word = injected[i].state[0] == ECC_UNCORRECTABLE &&
          injected[i].state[1] == ECC_UNCORRECTABLE;
      if (lost_word) begin
        check(words[n].state[0] == ECC_UNCORRECTABLE && words[n].state[1] == ECC_UNCORRECTABLE,
              $sformatf("%s: lost word %s was written", when, word_str(words[n].id)));
      end else begin
        check(words[n].state[0] == ECC_CLEAN && words[n].state[1] == ECC_CLEAN,
              $sformatf("%s: %s not repaired (%s, %s)", when, word_str(words[n].id),
                        words[n].state[0].name(), words[n].state[1].name()));
      end
    end
  endfunction

  // Lost words stay lost, so each later pass counts them again
  function automatic void count_lost_again();
    foreach (injected[i]) begin
      if (injected[i].state[0] == ECC_UNCORRECTABLE && injected[i].state[1] == ECC_UNCORRECTABLE)
      begin
        expect_uncorrectable += 2;
        expect_lost++;
      end
    end
  endfunction

  function automatic void heal_lost();
    foreach (injected[i]) set_state(injected[i].n, ECC_CLEAN, ECC_CLEAN);
  endfunction

  // Plants errors at the start of a pass and runs that pass to its end
  task automatic errors_pass(int unsigned count, bit race, string when);
    pause_at_pass_end();
    inject_errors(count, expect_corrected, expect_uncorrectable, expect_lost, first_lost);
    if (log_first < 0) log_first = first_lost;
    race_armed = race;
    enable = 1'b1;
    wait_pass();
    race_armed = 1'b0;
    repeat (WAVE_CYCLES + 2 * CFG.frame_len) @(posedge clk);
    check_counts(when);
    check_repaired(when);
  endtask

  task automatic do_clear();
    @(negedge clk);
    clear = 1'b1;
    @(negedge clk);
    clear = 1'b0;
    expect_corrected = 0;
    expect_uncorrectable = 0;
    expect_lost = 0;
    expect_dropped = 0;
    lost_events = 0;
    log_first = -1;
    @(posedge clk);
    #1;
    check(corrected == 0 && uncorrectable == 0 && lost == 0 && dropped == 0 && passes == 0 &&
              log_word == 0, "counts, passes or log not zero after a clear");
  endtask

  // MAIN
  initial begin
    build_words();
    read_seen = new[words.size()];
    engine_valid = 1'b0;
    engine_wave = '0;
    tap_root = '0;
    tap_default = '0;
    tap_node = '0;
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    repeat (20) @(posedge clk);
    check(!scrub_valid, "scrubber offers a wave before init is done");
    @(negedge clk);
    init_done = 1'b1;
    $display("%0d words per pass, %0d cycles per wave", words.size(), WAVE_CYCLES);

    // Clean memories: nothing counted, nothing written. With the engine idle
    // a pass takes a frame per word and at most two more per memory.
    wait_pass();
    wait_pass();
    check_counts("clean passes");
    check(scrub_writes == 0, $sformatf("%0d write-backs of clean words", scrub_writes));
    check(pass_frames >= words.size() && pass_frames <= words.size() + 2 * walk_memories() &&
              (pass_frames == pass_frames_expected || pass_frames + 1 == pass_frames_expected ||
               pass_frames == pass_frames_expected + 1),
          $sformatf("SCRUB_PASS_FRAMES %0d, %0d frames seen for %0d words in %0d memories",
                    pass_frames, pass_frames_expected, words.size(), walk_memories()));
    $display("idle pass: %0d frames, %0d cycles, for %0d words in %0d memories", pass_frames,
             pass_frames * CFG.frame_len, words.size(), walk_memories());

`ifndef TB_CFG_REDUCED

    // Engine idle, then lost words found again in the next pass
    errors_pass(ERRORS, 1'b0, "errors, engine idle");
    wait_pass();
    count_lost_again();
    repeat (WAVE_CYCLES + 2 * CFG.frame_len) @(posedge clk);
    check_counts("lost words counted again");
    heal_lost();

    // ENABLE is cleared right after the read of a word with one corrected
    // copy is taken. The write-back is still made, and at most the one read
    // already offered is taken while the scrubber is stopped.
    begin
      automatic int unsigned reads_before;
      pause_at_pass_end();
      watch_word = $urandom_range(words.size() - 1,
                                  depth(CFG, FAM_V4, first_stage(CFG, FAM_V4)));
      set_state(watch_word, ECC_CORRECTED, ECC_CLEAN);
      expect_corrected++;
      watch_read = 1'b0;
      enable = 1'b1;
      wait (watch_read);
      @(negedge clk);
      enable = 1'b0;
      reads_before = scrub_reads;
      repeat (WAVE_CYCLES + 6 * CFG.frame_len) @(posedge clk);
      check(words[watch_word].state[0] == ECC_CLEAN && words[watch_word].state[1] == ECC_CLEAN,
            $sformatf("write-back of %s not made after ENABLE was cleared",
                      word_str(words[watch_word].id)));
      check(scrub_reads <= reads_before + 1, $sformatf(
            "%0d reads taken after ENABLE was cleared", scrub_reads - reads_before));
      watch_word = -1;
      enable = 1'b1;
      wait_pass();
      repeat (WAVE_CYCLES + 2 * CFG.frame_len) @(posedge clk);
      check_counts("write-back after ENABLE cleared");
    end

    // Engine writes and reads clean words while the scrubber runs
    engine_pct = 70;
    engine_reads = 1'b1;
    errors_pass(ERRORS, 1'b0, "errors, engine busy");
    heal_lost();

    // The engine writes a word right after the scrubber read it, so the
    // write-back is dropped and the engine's contents stay
    engine_pct = 30;
    engine_reads = 1'b0;
    for (int r = 0; r < 4; r++) begin
      errors_pass(3, 1'b1, $sformatf("race %0d", r));
      heal_lost();
    end
    check(races != 0 && expect_dropped != 0, $sformatf(
          "%0d write-back races set up, %0d with the engine first", races, expect_dropped));

    // Engine in every slot 0: the scrubber lives on its guaranteed frames
    engine_pct = 100;
    errors_pass(ERRORS, 1'b0, "engine saturated");
    check(pass_frames >= PERIOD * (words.size() - 1), $sformatf(
          "saturated pass of %0d frames for %0d words at period %0d", pass_frames, words.size(),
          PERIOD));
    heal_lost();

    // Clear
    engine_pct = 0;
    pause_at_pass_end();
    do_clear();
    enable = 1'b1;
    wait_pass();
    check_counts("after clear");
`endif

    $display("%0d scrubber reads, %0d write-backs, %0d races", scrub_reads, scrub_writes, races);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_scrub failed");
    $finish;
  end

  initial begin
    wait (cyc > WATCHDOG);
    check(1'b0, $sformatf("watchdog: %0d cycles", WATCHDOG));
    $display("%0d passed, %0d failed", passed, failed);
    $fatal(1, "tb_scrub watchdog");
  end

endmodule
