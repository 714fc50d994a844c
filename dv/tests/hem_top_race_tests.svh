  // SCRUBBER RACES, LEAF ROWS AND UPDATES ON ENTRY BOUNDARIES
  localparam int unsigned RACE_TEST_BASE = 12000;

  string race_tests[$] = '{"scrub_race", "lookup_rows", "update_edges"};

  // Dispatch number of a test of this list, 0 when it is not one
  function automatic int unsigned race_number(string name);
    foreach (race_tests[i]) if (race_tests[i] == name) return RACE_TEST_BASE + i + 1;
    return 0;
  endfunction

  // FOCUSED LOOKUPS
  // A feeder keeps both lanes full with keys taken from a focus set (the
  // keys around the command in progress) and a wide set. Now and then both
  // lanes get the same key in the same cycle.
  typedef struct {
    int unsigned vrf;
    logic        family;
    addr_t       address;
  } focus_key_t;

  focus_key_t  focus_keys[$];
  focus_key_t  wide_keys[$];
  int unsigned focus_pct = 70;
  int unsigned pair_pct = 25;
  bit          feed_on = 1'b0;

  function automatic focus_key_t feed_pick();
    focus_key_t none = '{vrf: 0, family: FAM_V4, address: '0};
    if (focus_keys.size() != 0 && ($urandom_range(99) < focus_pct || wide_keys.size() == 0)) begin
      return focus_keys[$urandom_range(focus_keys.size()-1)];
    end
    if (wide_keys.size() != 0) return wide_keys[$urandom_range(wide_keys.size()-1)];
    return none;
  endfunction

  task automatic feeder();
    while (feed_on) begin
      @(negedge clk);
      while (feed_on && lane_q[0].size() < 4) begin
        focus_key_t first = feed_pick();
        focus_key_t second = ($urandom_range(99) < pair_pct) ? first : feed_pick();
        lane_q[0].push_back(gen.make_req(0, first.vrf, first.family, first.address));
        lane_q[1].push_back(gen.make_req(1, second.vrf, second.family, second.address));
      end
    end
  endtask

  task automatic feed_start();
    feed_on = 1'b1;
    fork
      feeder();
    join_none
  endtask

  task automatic feed_stop();
    feed_on = 1'b0;
    @(negedge clk);
    wait_lookups();
  endtask

  function automatic void focus_add(ref focus_key_t keys[$], input int unsigned vrf,
                                    input logic family, input addr_t address);
    keys.push_back('{vrf: vrf, family: family, address: address & len_mask(family_bits(family))});
  endfunction

  // A key and its neighbours one step below and above.
  function automatic void focus_around(ref focus_key_t keys[$], input int unsigned vrf,
                                       input logic family, input addr_t address);
    focus_add(keys, vrf, family, address - family_step(family));
    focus_add(keys, vrf, family, address);
    focus_add(keys, vrf, family, address + family_step(family));
  endfunction

  // SAME KEY ON BOTH LANES
  // Lookups of one key accepted on both lanes in the same cycle see the same
  // table, so their answers must be equal.
  bit              pair_check_on = 1'b0;
  longint unsigned pairs_checked = 0;

  always @(posedge clk) begin
    if (pair_check_on && rst_n && rsp_valid[0] && rsp_valid[1] && expected[0].size() != 0 &&
        expected[1].size() != 0) begin
      automatic hem_ref_lookup first = expected[0][0];
      automatic hem_ref_lookup second = expected[1][0];
      if (first.accept_cycle == second.accept_cycle && first.accept_cycle + LATENCY == cyc &&
          first.req.vrf == second.req.vrf && first.req.family == second.req.family &&
          to_addr(first.req.family, first.req.key) == to_addr(second.req.family, second.req.key)) begin
        pairs_checked++;
        if (rsp[0].status != rsp[1].status || rsp[0].length != rsp[1].length ||
            rsp[0].next_hop != rsp[1].next_hop) begin
          fail($sformatf(
               "vrf %0d family %0d key %032h accepted on both lanes at %0d: lane 0 {status %0d, length %0d, next hop 0x%05h}, lane 1 {status %0d, length %0d, next hop 0x%05h}",
               first.req.vrf, first.req.family, to_addr(first.req.family, first.req.key),
               first.accept_cycle, rsp[0].status, rsp[0].length, rsp[0].next_hop, rsp[1].status,
               rsp[1].length, rsp[1].next_hop));
        end else begin
          pass();
        end
      end
    end
  end

  // Over the window since measure_start: both lanes at full rate with a
  // fixed latency, and pairs of one key compared.
  function automatic void race_rate(string what);
    void'(measure_stop(what));
    lookup_targets(what);
    $display("MEASURE %s: %0d lookups of one key on both lanes in one cycle compared", what,
             pairs_checked);
    if (pairs_checked == 0) fail($sformatf("%s: no lookup pair of one key was compared", what));
  endfunction

  // ==========================================================================
  // SCRUBBER WRITE-BACKS AGAINST ENGINE WRITES OF THE SAME WORD
  // Each target is the IPv4 root leaf of a VRF of its own, holding one flip
  // in lane 0's copy. SCRUB_PERIOD is written as 1 and runs as 2, so the
  // scrubber also takes one frame in two while the engine offers waves. For
  // each target the scrubber is held a few words short of it. The command
  // that rewrites the leaf (an insert of a host route or the delete of the
  // planted one) and the scrubber's restart are then started at a spread of
  // distances, so that the engine's write lands in the frames before, at
  // and after the scrubber's read of the word. The scrubber is held again
  // two words past the target, once its decision on the target is taken.
  // The engine's write puts a flip of its own in lane 1's copy, so every
  // target gives exactly one correction, and the writes of the word at both
  // memories tell what the scrubber did:
  //
  // - read before the engine's write and written back first: the old word,
  //   then the engine's,
  // - read before the engine's write and dropped: the engine's word alone,
  //   counted in SCRUB_DROPPED,
  // - read after the engine's write: the engine's word, then the same again.
  //
  // The old word must never be written after the engine's write. Which case
  // applies is checked against the scrubber's reads of the word, seen at
  // lane 0's memory in the frame phase of the reserved slot, where no lookup
  // reads it. Lookups run at full rate on the targets throughout.
  localparam int unsigned RACE_VRF = 8;
  localparam int unsigned RACE_VRFS = 240;
  localparam int unsigned RACE_SPACING = 15;  // words between planted targets
  localparam int unsigned RACE_HOLD = 8;  // words short of the target when the hold is asked
  localparam int unsigned RACE_TRIES = 24;
  localparam int unsigned RACE_PART = 0;

  `define HEM_RACE_LEAF(l) dut.g_lane[l].u_lane.g_stage[LAST_STAGE].g_used.u_stage.g_family[0].g_mem.u_mem.u_ram

  bit              race_watch = 1'b0;
  longint unsigned race_slot = 0;  // latest cycle with the lanes not ready
  int unsigned     race_phase_count[FRAME];
  int              race_phase = -1;
  bit              race_commanded[int];  // words that commands read after the build
  int              race_pos = -1;  // last word read by the scrubber
  int              race_target = -1;
  longint unsigned race_target_reads[$];  // slot-phase reads of the target

  always @(posedge clk) begin
    if (rst_n && init_seen && !req_ready[0]) race_slot = cyc;
  end

  always @(negedge clk) begin
    if (race_watch && rst_n && `HEM_RACE_LEAF(0).en_i && !`HEM_RACE_LEAF(0).write_i) begin
      automatic int address = int'(`HEM_RACE_LEAF(0).addr_i);
      automatic int unsigned phase = int'((cyc - race_slot) % FRAME);
      if (race_phase < 0) begin
        race_phase_count[phase]++;
      end else if (phase == race_phase) begin
        if (address == race_target) race_target_reads.push_back(cyc);
        else if (!race_commanded.exists(address)) race_pos = address;
      end
    end
  end

  `undef HEM_RACE_LEAF

  typedef struct {
    int unsigned     word;
    int unsigned     vrf;
    bit              delete_cmd;
    int              delay;  // scrubber restart less doorbell, in cycles
    int              gap;  // words left before the target when held
    longint unsigned write_cycle;
    longint          read_offset;  // scrubber's read less the engine's write
    bit              read_after;
    int              outcome;  // 0 written back first, 1 dropped, 2 read after the write
  } race_try_t;

  race_try_t race_log[$];

  function automatic logic [KEY_W-1:0] race_base(int unsigned vrf);
    return ip4(10, vrf, 0, 0);
  endfunction

  function automatic logic [KEY_W-1:0] race_planted(int unsigned vrf);
    return ip4(10, vrf, 1, 1);
  endfunction

  function automatic logic [KEY_W-1:0] race_inserted(int unsigned vrf);
    return ip4(10, vrf, 2, 2);
  endfunction

  function automatic void race_focus(ref focus_key_t keys[$], input int unsigned vrf);
    focus_around(keys, vrf, FAM_V4, to_addr(FAM_V4, race_planted(vrf)));
    focus_around(keys, vrf, FAM_V4, to_addr(FAM_V4, race_inserted(vrf)));
    focus_add(keys, vrf, FAM_V4, to_addr(FAM_V4, race_base(vrf)));
    focus_add(keys, vrf, FAM_V4, to_addr(FAM_V4, ip4(10, vrf, 255, 255)));
    focus_add(keys, vrf, FAM_V4, to_addr(FAM_V4, ip4(10, vrf + 1, 0, 0)));
  endfunction

  // The phase of the reserved slot at the leaf memory is taken from the
  // scrubber's first reads there, made while no lookup runs.
  task automatic race_calibrate();
    int unsigned total = 0;
    int          best = 0;
    longint unsigned start = cyc;
    while (total < 32) begin
      repeat (200) @(posedge clk);
      kick();
      total = 0;
      foreach (race_phase_count[p]) total += race_phase_count[p];
      if (cyc - start > scrub_pass_cycles()) begin
        fail("scrubber never read the IPv4 leaf memory");
        return;
      end
    end
    foreach (race_phase_count[p]) if (race_phase_count[p] > race_phase_count[best]) best = p;
    if (race_phase_count[best] != total) begin
      fail($sformatf("leaf reads with no lookup running fall in more than one frame phase (%0d of %0d in phase %0d)",
                     race_phase_count[best], total, best));
    end else begin
      pass();
    end
    race_phase = best;
    note($sformatf("scrubber reads the IPv4 leaf memory in frame phase %0d", best));
  endtask

  // Runs the scrubber until it has read the given word, then holds it.
  task automatic race_hold_after(int unsigned word);
    longint unsigned start = cyc;
    reg_write(REG_SCRUB_CTRL, SCRUB_ENABLE);
    while (race_pos < int'(word)) begin
      @(posedge clk);
      if ((cyc - start) % 1000 == 0) kick();
      if (cyc - start > scrub_pass_cycles()) begin
        fail($sformatf("scrubber never read leaf word %0d", word));
        return;
      end
    end
    reg_write(REG_SCRUB_CTRL, 32'h0);
    repeat (8 * FRAME) @(posedge clk);
  endtask

  // Doorbell to the engine's write of a clean word, with the scrubber held.
  task automatic race_lead(hem_cmd_t cmd, int unsigned word, output int unsigned lead);
    longint unsigned rung;
    follow[word] = '{vrf: cmd.vrf, lane: 1, flips: 0, default: '0};
    submit(RACE_PART, cmd, 1'b0);
    while (sw_queue[RACE_PART].size() != 0) @(posedge clk);
    ring_doorbell(RACE_PART);
    rung = submitted[RACE_PART][$].doorbell_cycle;
    wait_stored(RACE_PART);
    settle_waves();
    lead = follow[word].engine_written ? int'(follow[word].engine_cycle - rung) : 0;
    if (!follow[word].engine_written) fail($sformatf("no engine write of leaf word %0d", word));
    follow.delete(word);
  endtask

  task automatic race_try(int unsigned word, int unsigned vrf, bit delete_cmd, int delay);
    race_try_t       entry;
    hem_cmd_t        cmd;
    longint unsigned rung;
    longint unsigned enabled;
    longint unsigned start;
    entry = '{word: word, vrf: vrf, delete_cmd: delete_cmd, delay: delay, default: '0};

    // Held short of the target
    race_hold_after(word - RACE_HOLD);
    entry.gap = int'(word) - race_pos - 1;
    if (entry.gap <= 0) begin
      fail($sformatf("scrubber held at word %0d, not short of target %0d", race_pos, word));
      return;
    end
    race_target = int'(word);
    race_target_reads.delete();
    focus_keys.delete();
    race_focus(focus_keys, vrf);

    // The engine's write takes a flip in lane 1's copy, the old word written
    // back does not
    inject_arm(TARGET_NODE, 1, LAST_STAGE, int'(FAM_V4), 1'b0, word, 1);
    inject_skip = 1'b1;
    inject_skip_word = follow[word].old_word;
    if (delete_cmd) cmd = gen.make_cmd(OP_DELETE, FAM_V4, vrf, race_planted(vrf), 32, 20'h0);
    else cmd = gen.make_cmd(OP_INSERT, FAM_V4, vrf, race_inserted(vrf), 32, 20'(20'h71000 + vrf));
    submit(RACE_PART, cmd, 1'b0);
    while (sw_queue[RACE_PART].size() != 0) @(posedge clk);
    if (delay >= 0) begin
      ring_doorbell(RACE_PART);
      rung = submitted[RACE_PART][$].doorbell_cycle;
      while (cyc < rung + longint'(delay)) @(posedge clk);
      reg_write(REG_SCRUB_CTRL, SCRUB_ENABLE);
      enabled = reg_last_accept;
    end else begin
      reg_write(REG_SCRUB_CTRL, SCRUB_ENABLE);
      enabled = reg_last_accept;
      while (cyc < enabled + longint'(-delay)) @(posedge clk);
      ring_doorbell(RACE_PART);
      rung = submitted[RACE_PART][$].doorbell_cycle;
    end
    entry.delay = int'(longint'(enabled) - longint'(rung));

    // The scrubber is held again two words past the target, by when its
    // decision on the target has been taken
    start = cyc;
    while (race_pos < int'(word) + 2) begin
      @(posedge clk);
      if (cyc - start > 20000) begin
        fail($sformatf("scrubber did not pass word %0d", word));
        break;
      end
    end
    reg_write(REG_SCRUB_CTRL, 32'h0);
    wait_stored(RACE_PART);
    repeat (8 * FRAME) @(posedge clk);
    settle_waves();
    inject.armed = 1'b0;
    inject_skip = 1'b0;
    race_target = -1;

    // What the scrubber did
    entry.write_cycle = follow[word].engine_cycle;
    entry.read_after = 1'b0;
    entry.read_offset = 0;
    // A slot read of the target after the engine's write is the
    // scrubber's, because the command's own probe comes before its write.
    // One before it may be either.
    foreach (race_target_reads[i]) begin
      if (race_target_reads[i] > entry.write_cycle && !entry.read_after) begin
        entry.read_offset = longint'(race_target_reads[i] - entry.write_cycle);
        entry.read_after = 1'b1;
      end
    end
    if (follow[word].old_before[0] != 0) entry.outcome = 0;
    else if (follow[word].repairs[0] != 0) entry.outcome = 2;
    else entry.outcome = 1;
    note($sformatf("race word %0d (vrf %0d, %s): restart %0d cycles after the doorbell, %0d words short, scrubber read %s, %s",
                   word, vrf, delete_cmd ? "delete" : "insert", entry.delay, entry.gap,
                   entry.read_after ? $sformatf("%0d cycles after the write", entry.read_offset) :
                   "before the write",
                   (entry.outcome == 0) ? "written back first" : (entry.outcome == 1) ?
                   "write-back dropped" : "engine's word written back"));
    note(follow_text(word));

    // Writes of the word at both memories
    if (!follow[word].engine_written || follow[word].old_after[0] != 0 ||
        follow[word].old_after[1] != 0 || follow[word].others[0] != 0 ||
        follow[word].others[1] != 0 || follow[word].old_before[0] != follow[word].old_before[1] ||
        follow[word].repairs[0] != follow[word].repairs[1] || follow[word].old_before[0] > 1 ||
        follow[word].repairs[0] > 1 ||
        (follow[word].old_before[0] != 0 && follow[word].repairs[0] != 0)) begin
      fail($sformatf("writes of raced word %0d: %s", word, follow_text(word)));
    end else begin
      pass();
    end

    // The outcome the scrubber's read allows
    if (entry.read_after != (entry.outcome == 2)) begin
      fail($sformatf("raced word %0d: scrubber read %s the engine's write, but %s", word,
                     entry.read_after ? "after" : "before", (entry.outcome == 2) ?
                     "the engine's word was written back" : "the old word was the one checked"));
    end else begin
      pass();
    end
    if (race_target_reads.size() == 0) fail($sformatf("no slot read of raced word %0d seen", word));
    race_log.push_back(entry);
  endtask

  task automatic test_scrub_race();
    int unsigned   word_of[int];
    int unsigned   vrf_at[int];
    int unsigned   words[$];
    int unsigned   targets[$];
    int unsigned   vrfs[$];
    int unsigned   lead[2];
    int unsigned   calibration[2];
    int unsigned   outcomes[3] = '{0, 0, 0};
    int unsigned   tried = 0;
    int unsigned   skipped = 0;  // passed by the scrubber, so corrected and written back
    int unsigned   sweep_low;
    int unsigned   sweep_span;
    bit            planted;
    scrub_counts_t window_start;
    scrub_counts_t after;
    logic   [31:0] data;

    start_test();
    ecc_setup();
    u_axil.delay_pct = 0;
    follow.delete();
    race_log.delete();
    race_commanded.delete();
    foreach (race_phase_count[p]) race_phase_count[p] = 0;
    race_phase = -1;
    race_pos = -1;
    race_target = -1;
    inject_skip = 1'b0;
    pairs_checked = 0;

    // The shortest legal period, and the walk starts while the tables load
    reg_write(REG_SCRUB_PERIOD, 1);
    reg_expect(REG_SCRUB_PERIOD, 2, 32'hFF, "SCRUB_PERIOD after a write of 1");
    race_watch = 1'b1;
    reg_write(REG_SCRUB_CTRL, SCRUB_ENABLE);

    // One root leaf per VRF
    for (int unsigned v = RACE_VRF; v < RACE_VRF + RACE_VRFS; v++) begin
      ins(RACE_PART, v, FAM_V4, race_base(v), 16, 20'(20'h70000 + v));
      vrfs.push_back(v);
    end
    wait_commands();
    for (int unsigned v = RACE_VRF; v < RACE_VRF + RACE_VRFS; v++) begin
      hem_root_t root = root_of(0, v, FAM_V4);
      if (!root.valid || root.stage != LAST_STAGE) begin
        fail($sformatf("vrf %0d: root entry 0x%h after one insert", v, root));
        race_watch = 1'b0;
        return;
      end
      word_of[v] = root.ptr;
      vrf_at[int'(root.ptr)] = v;
      words.push_back(root.ptr);
    end
    words.sort();
    note($sformatf("root leaves from word %0d to %0d", words[0], words[$]));

    // The two highest words time the commands, the targets lie below them
    calibration[0] = vrf_at[words[$]];
    calibration[1] = vrf_at[words[$-1]];
    race_commanded[int'(words[$])] = 1'b1;
    race_commanded[int'(words[$-1])] = 1'b1;
    for (int i = int'(RACE_HOLD) + 2; i + 3 < words.size() && targets.size() < RACE_TRIES;
         i += RACE_SPACING) begin
      targets.push_back(words[i]);
      race_commanded[int'(words[i])] = 1'b1;
    end

    // Flips in lane 0's copy of every target, written by the planted route
    foreach (targets[i]) begin
      int unsigned word = targets[i];
      int unsigned vrf = vrf_at[word];
      int unsigned hits_before = inject_hits;
      follow[word] = '{vrf: vrf, lane: 1, flips: 1, planting: 1'b1, default: '0};
      inject_arm(TARGET_NODE, 0, LAST_STAGE, int'(FAM_V4), 1'b0, word, 1);
      ins(RACE_PART, vrf, FAM_V4, race_planted(vrf), 32, 20'(20'h72000 + vrf));
      wait_commands();
      inject.armed = 1'b0;
      follow[word].planting = 1'b0;
      planted = inject_hits == hits_before + 1 && follow[word].have_old &&
          word_of[vrf] == root_of(0, vrf, FAM_V4).ptr;
      if (!planted) begin
        fail($sformatf("vrf %0d: no flip planted in its root leaf %0d", vrf, word));
        race_watch = 1'b0;
        return;
      end
    end

    // Doorbell to the engine's write, for an insert and for a delete
    race_calibrate();
    reg_write(REG_SCRUB_CTRL, 32'h0);
    race_lead(gen.make_cmd(OP_INSERT, FAM_V4, calibration[0], race_inserted(calibration[0]), 32,
                           20'h73000), words[$], lead[0]);
    race_lead(gen.make_cmd(OP_DELETE, FAM_V4, calibration[0], race_inserted(calibration[0]), 32,
                           20'h0), words[$], lead[1]);
    note($sformatf("engine writes the leaf %0d cycles after the doorbell for an insert, %0d for a delete",
                   lead[0], lead[1]));
    if (race_pos >= int'(targets[0]) - int'(RACE_HOLD)) begin
      fail($sformatf("scrubber at word %0d before the first target %0d was raced", race_pos,
                     targets[0]));
      race_watch = 1'b0;
      return;
    end

    // The races, with lookups at full rate on every target VRF
    foreach (targets[i]) race_focus(wide_keys, vrf_at[targets[i]]);
    race_hold_after(targets[0] - RACE_HOLD - 6);
    scrub_counts(window_start);
    pair_check_on = 1'b1;
    feed_start();
    repeat (2 * LATENCY) @(posedge clk);
    measure_start();
    sweep_span = 13 * FRAME;
    foreach (targets[i]) begin
      bit delete_cmd = i % 2 == 1;
      int unsigned base = delete_cmd ? lead[1] : lead[0];
      int delay;
      if (race_pos >= int'(targets[i]) - int'(RACE_HOLD)) begin
        note($sformatf("target %0d skipped: the scrubber stands at word %0d", targets[i], race_pos));
        skipped++;
        continue;
      end
      // Restarts spread from well before the doorbell's write to after it
      sweep_low = 16 * FRAME;
      delay = int'(base) - int'(sweep_low) + int'((i / 2) * sweep_span / ((targets.size() + 1) / 2));
      race_try(targets[i], vrf_at[targets[i]], delete_cmd, delay);
      tried++;
    end
    race_rate("scrub_race, lookups while the scrubber and the engine write the same words");
    feed_stop();
    pair_check_on = 1'b0;
    focus_keys.delete();
    wide_keys.delete();
    scrub_counts(after);

    // Every target gave one correction, and each drop is counted
    foreach (race_log[i]) outcomes[race_log[i].outcome]++;
    $display("MEASURE scrub_race: %0d races at SCRUB_PERIOD 2 (%0d targets passed unraced), %0d written back before the engine's write, %0d dropped, %0d read after it; corrected +%0d, uncorrectable +%0d, lost +%0d, dropped +%0d",
             tried, skipped, outcomes[0], outcomes[1], outcomes[2],
             after.corrected - window_start.corrected,
             after.uncorrectable - window_start.uncorrectable, after.lost - window_start.lost,
             after.dropped - window_start.dropped);
    begin
      string delays = "";
      foreach (race_log[i]) begin
        delays = {delays, $sformatf(" %0d:%s", race_log[i].delay, (race_log[i].outcome == 0) ?
                                    "first" : (race_log[i].outcome == 1) ? "dropped" : "after")};
      end
      $display("MEASURE scrub_race: restart less doorbell in cycles, and what the scrubber did:%s",
               delays);
    end
    if (after.corrected - window_start.corrected != tried + skipped ||
        after.uncorrectable != window_start.uncorrectable ||
        after.lost != window_start.lost || after.dropped - window_start.dropped != outcomes[1]) begin
      fail($sformatf("scrubber counts over %0d races: corrected +%0d uncorrectable +%0d lost +%0d dropped +%0d, expected +%0d +0 +0 +%0d",
                     tried, after.corrected - window_start.corrected,
                     after.uncorrectable - window_start.uncorrectable,
                     after.lost - window_start.lost, after.dropped - window_start.dropped,
                     tried + skipped, outcomes[1]));
    end else begin
      pass();
    end
    for (int k = 0; k < 3; k++) begin
      if (outcomes[k] == 0) begin
        fail($sformatf("no race ended %s", (k == 0) ? "with the write-back first" :
                       (k == 1) ? "with the write-back dropped" : "with the read after the write"));
      end
    end
    if (tried + 2 < targets.size() || tried < 12) begin
      fail($sformatf("only %0d of %0d targets raced", tried, targets.size()));
    end

    // Correctable errors only: no log entry and no interrupt
    reg_expect(REG_SCRUB_LOG, 32'h0, 32'hFFFF_FFFF, "SCRUB_LOG after correctable errors only");
    reg_expect(REG_ECC_LOG_STATUS, 32'h0, 32'h3, "ECC_LOG_STATUS after correctable errors only");
    reg_expect(REG_ECC_UNCORRECTABLE, 32'h0, 32'hFFFF_FFFF, "ECC_UNCORRECTABLE after the races");
    reg_expect(REG_IRQ_STATUS, 32'h0, IRQ_ECC | IRQ_SCRUB, "IRQ_STATUS ECC and SCRUB");

    // Every target VRF answers as the model after the races
    race_watch = 1'b0;
    follow.delete();
    begin
      int unsigned raced[$];
      foreach (race_log[i]) raced.push_back(race_log[i].vrf);
      sweep(raced, 4);
    end
    u_axil.delay_pct = 30;
  endtask

  // ==========================================================================
  // LOOKUPS ACROSS THE ROWS OF THE LEAF MEMORIES
  // The allocator hands leaf words out from the top of each memory, so a
  // table small enough for the simulator keeps its leaves in the top few
  // hundred words, inside one row of the deepest macros. Each VRF of this
  // test holds one root leaf, and its first write is moved to a word chosen
  // across the whole memory: the leaf's write address is redirected in both
  // copies and the root entry written with it is rewritten to point there,
  // with its check bits made again by the SECDED code of the
  // microarchitecture note. This is the state after the words above it had
  // been taken and given back. The word the allocator popped stays unused,
  // and no command of the test frees a leaf or takes words deep enough to
  // reach a moved one. Lookups then alternate between leaves far apart on
  // both lanes, while inserts, replaces and deletes rewrite the same leaves
  // in place through the reserved slot.
  localparam int unsigned ROWS_VRF = 160;
  localparam int unsigned ROWS_PER_FAMILY = 24;
  localparam int unsigned ROWS_PART = 0;
  localparam int unsigned ROWS_TOP_KEEP = 600;  // top words left to the allocator
  localparam int unsigned ROWS_EXTRA[2] = '{6, 2};  // host routes a leaf may take beside its base

  `define HEM_ROWS_LEAF(l, f) dut.g_lane[l].u_lane.g_stage[LAST_STAGE].g_used.u_stage.g_family[f].g_mem.u_mem.u_ram
  `define HEM_ROWS_ROOT(l) dut.g_lane[l].u_lane.u_ingress.u_root_table

  localparam int unsigned ROOT_DATA_W = $bits(hem_root_t);

  bit          rows_armed = 1'b0;
  logic        rows_family;
  int unsigned rows_vrf;
  int          rows_from = -1;
  int unsigned rows_to;
  int unsigned rows_moves = 0;  // writes redirected or rewritten, per VRF

  // Root record with its check bits, as stored: {parity, Hamming bits, record}.
  function automatic logic [63:0] rows_root_word(hem_root_t record, int unsigned word_w);
    logic [SECDED_GRANULE_W-1:0] data = '0;
    logic [63:0]                 word = '0;
    int unsigned                 hamming_w = word_w - ROOT_DATA_W - 1;
    logic                        parity;
    data[ROOT_DATA_W-1:0] = record;
    word[ROOT_DATA_W-1:0] = record;
    parity = ^data;
    for (int unsigned k = 0; k < hamming_w; k++) begin
      word[ROOT_DATA_W+k] = ^(data & secded_mask(ROOT_DATA_W, k));
      parity = parity ^ word[ROOT_DATA_W+k];
    end
    word[ROOT_DATA_W+hamming_w] = parity;
    return word;
  endfunction

  for (genvar l = 0; l < LANES; l++) begin : g_rows
    logic [63:0] root_word;
    int unsigned leaf_address;

    always @(negedge clk) begin
      if (rows_armed && rst_n && `HEM_ROWS_ROOT(l).en_i && `HEM_ROWS_ROOT(l).write_i &&
          int'(`HEM_ROWS_ROOT(l).addr_i) == int'(rows_family) * VRFS + rows_vrf) begin
        automatic int unsigned word_w = $bits(`HEM_ROWS_ROOT(l).wdata_i);
        automatic logic [63:0] written = 64'(`HEM_ROWS_ROOT(l).wdata_i);
        automatic hem_root_t record = hem_root_t'(written[ROOT_DATA_W-1:0]);
        if (word_w != ROOT_DATA_W + secded_check_w(ROOT_DATA_W)) begin
          fail($sformatf("root table word of %0d bits, expected %0d", word_w,
                         ROOT_DATA_W + secded_check_w(ROOT_DATA_W)));
        end else if (rows_root_word(record, word_w) != written) begin
          fail($sformatf("root table word 0x%h differs from its record encoded (0x%h)", written,
                         rows_root_word(record, word_w)));
        end else if (record.valid && record.stage == LAST_STAGE &&
                     (rows_from < 0 || int'(record.ptr) == rows_from)) begin
          rows_from = int'(record.ptr);
          record.ptr = PTR_W'(rows_to);
          root_word = rows_root_word(record, word_w);
          rows_moves++;
          // The forced port is narrower than the encoded word, whose upper
          // bits are zero.
          /* verilator lint_off WIDTHTRUNC */
          force `HEM_ROWS_ROOT(l).wdata_i = root_word;
          /* verilator lint_on WIDTHTRUNC */
          @(posedge clk);
          #1;
          release `HEM_ROWS_ROOT(l).wdata_i;
        end
      end
    end

    for (genvar f = 0; f < 2; f++) begin : g_family
      always @(negedge clk) begin
        if (rows_armed && rst_n && rows_family == 1'(f) && `HEM_ROWS_LEAF(l, f).en_i &&
            `HEM_ROWS_LEAF(l, f).write_i &&
            (rows_from < 0 || int'(`HEM_ROWS_LEAF(l, f).addr_i) == rows_from)) begin
          rows_from = int'(`HEM_ROWS_LEAF(l, f).addr_i);
          leaf_address = rows_to;
          rows_moves++;
          // The address is below the leaf memory's depth, so its upper bits
          // are zero.
          /* verilator lint_off WIDTHTRUNC */
          force `HEM_ROWS_LEAF(l, f).addr_i = leaf_address;
          /* verilator lint_on WIDTHTRUNC */
          @(posedge clk);
          #1;
          release `HEM_ROWS_LEAF(l, f).addr_i;
        end
      end
    end
  end

  // READS PER ROW
  // Lookup reads of each leaf memory in consecutive cycles, and how many of
  // those pairs change block at three macro depths.
  localparam int unsigned ROWS_DEPTHS[3] = '{64, 256, 2048};

  bit              rows_count_on = 1'b0;
  longint unsigned rows_pairs[LANES][2];
  longint unsigned rows_changed[LANES][2][3];
  longint unsigned rows_reads[LANES][2];
  bit              rows_seen_block[2][int];  // 2048-word blocks read

  for (genvar l = 0; l < LANES; l++) begin : g_rows_count
    for (genvar f = 0; f < 2; f++) begin : g_family
      longint unsigned last_cycle = 0;
      int unsigned     last_address = 0;
      always @(negedge clk) begin
        if (rows_count_on && rst_n && `HEM_ROWS_LEAF(l, f).en_i && !`HEM_ROWS_LEAF(l, f).write_i) begin
          automatic int unsigned address = int'(`HEM_ROWS_LEAF(l, f).addr_i);
          rows_reads[l][f]++;
          rows_seen_block[f][address/2048] = 1'b1;
          if (last_cycle + 1 == cyc) begin
            rows_pairs[l][f]++;
            for (int d = 0; d < 3; d++) begin
              if (address / ROWS_DEPTHS[d] != last_address / ROWS_DEPTHS[d]) rows_changed[l][f][d]++;
            end
          end
          last_cycle = cyc;
          last_address = address;
        end
      end
    end
  end

  `undef HEM_ROWS_LEAF
  `undef HEM_ROWS_ROOT

  typedef struct {
    int unsigned vrf;
    logic        family;
    int unsigned word;
    int unsigned extra;  // host routes held beside the base
    bit          held[8];
  } rows_leaf_t;

  rows_leaf_t rows_leaves[2][$];

  function automatic addr_t rows_base(logic family, int unsigned vrf);
    if (family == FAM_V4) return to_addr(FAM_V4, ip4(10, vrf, 0, 0));
    return {16'h2001, 16'h0db8, 16'(vrf), 80'd0};
  endfunction

  function automatic int unsigned rows_base_len(logic family);
    return family ? 48 : 16;
  endfunction

  // Host route k of a leaf: a /32 for IPv4, a /64 for IPv6.
  function automatic addr_t rows_host(logic family, int unsigned vrf, int unsigned k);
    if (family == FAM_V4) return to_addr(FAM_V4, ip4(10, vrf, 16 * k + 3, 7));
    return rows_base(family, vrf) | (addr_t'(16 * k + 3) << 64);
  endfunction

  function automatic int unsigned rows_host_len(logic family);
    return family ? 64 : 32;
  endfunction

  function automatic void rows_keys(ref focus_key_t keys[$], input logic family,
                                    input int unsigned vrf);
    addr_t base = rows_base(family, vrf);
    addr_t last = route_end(family, base, rows_base_len(family));
    focus_add(keys, vrf, family, base);
    focus_add(keys, vrf, family, last);
    for (int unsigned k = 0; k < 8; k++) focus_around(keys, vrf, family, rows_host(family, vrf, k));
  endfunction

  // A leaf moved to the given word by its first insert.
  task automatic rows_place(logic family, int unsigned vrf, int unsigned word);
    rows_leaf_t leaf;
    rows_family = family;
    rows_vrf = vrf;
    rows_from = -1;
    rows_to = word;
    rows_moves = 0;
    rows_armed = 1'b1;
    submit(ROWS_PART, gen.make_cmd(OP_INSERT, family, vrf, to_key(family, rows_base(family, vrf), '0),
                                   rows_base_len(family), 20'(20'h50000 + 2 * vrf + family)));
    wait_commands();
    rows_armed = 1'b0;
    if (rows_moves != 2 * LANES || root_of(0, vrf, family).valid !== 1'b1) begin
      fail($sformatf("vrf %0d family %0d: %0d writes moved to word %0d, expected a leaf and a root entry in each copy",
                     vrf, family, rows_moves, word));
      return;
    end
    pass();
    leaf = '{vrf: vrf, family: family, word: word, extra: 0, default: '0};
    rows_leaves[family].push_back(leaf);
  endtask

  // One command on a random moved leaf: a new host route while there is
  // room, else a delete or a replace of one it holds.
  function automatic hem_cmd_t rows_command(int families);
    logic        family = (families == 2) ? 1'($urandom_range(1)) : 1'(families);
    int unsigned i = $urandom_range(rows_leaves[family].size() - 1);
    int unsigned vrf = rows_leaves[family][i].vrf;
    int unsigned k = $urandom_range(7);
    int unsigned roll = $urandom_range(2);
    bit          held = rows_leaves[family][i].held[k];
    addr_t       host = rows_host(family, vrf, k);
    if (!held && rows_leaves[family][i].extra < ROWS_EXTRA[family]) begin
      rows_leaves[family][i].held[k] = 1'b1;
      rows_leaves[family][i].extra++;
      return gen.make_cmd(OP_INSERT, family, vrf, to_key(family, host, '0), rows_host_len(family),
                          20'($urandom));
    end
    for (int unsigned j = 0; j < 8 && !held; j++) begin
      if (rows_leaves[family][i].held[j]) begin
        k = j;
        held = 1'b1;
      end
    end
    host = rows_host(family, vrf, k);
    if (held && roll != 0) begin
      rows_leaves[family][i].held[k] = 1'b0;
      rows_leaves[family][i].extra--;
      return gen.make_cmd(OP_DELETE, family, vrf, to_key(family, host, '0), rows_host_len(family),
                          20'h0);
    end
    if (held) begin
      return gen.make_cmd(OP_INSERT, family, vrf, to_key(family, host, '0), rows_host_len(family),
                          20'($urandom));
    end
    return gen.make_cmd(OP_INSERT, family, vrf, to_key(family, rows_base(family, vrf), '0),
                        rows_base_len(family), 20'($urandom));
  endfunction

  // Keys of the moved leaves, ordered so that each lookup goes to a leaf
  // far from the one before it on its lane.
  function automatic void rows_sequence(int families, ref focus_key_t keys_out[$]);
    rows_leaf_t order[$];
    int unsigned half;
    keys_out.delete();
    for (int f = 0; f < 2; f++) begin
      if (families != 2 && families != f) continue;
      for (int i = 0; i < rows_leaves[f].size(); i++) order.push_back(rows_leaves[f][i]);
    end
    order.sort(x) with (x.word + (x.family ? 32'h10_0000 : 0));
    half = (order.size() + 1) / 2;
    for (int unsigned round = 0; round < 6; round++) begin
      for (int unsigned i = 0; i < half; i++) begin
        for (int unsigned side = 0; side < 2; side++) begin
          int unsigned at = (side == 0) ? i : i + half;
          focus_key_t keys[$];
          if (at >= order.size()) continue;
          rows_keys(keys, order[at].family, order[at].vrf);
          keys_out.push_back(keys[$urandom_range(keys.size()-1)]);
        end
      end
    end
  endfunction

  bit          rows_feed_on = 1'b0;
  focus_key_t  rows_order[$];

  // Lane 1 runs the same order a third of the way on, so both lanes change
  // leaf in every cycle.
  task automatic rows_feeder();
    int unsigned at = 0;
    while (rows_feed_on) begin
      @(negedge clk);
      while (rows_feed_on && lane_q[0].size() < 4 && rows_order.size() != 0) begin
        focus_key_t first = rows_order[at%rows_order.size()];
        focus_key_t second = ($urandom_range(99) < pair_pct) ? first :
            rows_order[(at + rows_order.size() / 3) % rows_order.size()];
        lane_q[0].push_back(gen.make_req(0, first.vrf, first.family, first.address));
        lane_q[1].push_back(gen.make_req(1, second.vrf, second.family, second.address));
        at++;
      end
    end
  endtask

  task automatic rows_phase(string what, int families, int unsigned cycles);
    longint unsigned start;
    int unsigned     commands = 0;
    rows_sequence(families, rows_order);
    for (int l = 0; l < LANES; l++) begin
      for (int f = 0; f < 2; f++) begin
        rows_pairs[l][f] = 0;
        rows_reads[l][f] = 0;
        for (int d = 0; d < 3; d++) rows_changed[l][f][d] = 0;
      end
    end
    rows_feed_on = 1'b1;
    fork
      rows_feeder();
    join_none
    repeat (2 * LATENCY) @(posedge clk);
    rows_count_on = 1'b1;
    measure_start();
    start = cyc;
    while (cyc - start < cycles) begin
      submit(ROWS_PART, rows_command(families), $urandom_range(2) != 0);
      commands++;
      if (outstanding(ROWS_PART) > 3) begin
        doorbell(ROWS_PART);
        wait_partition(ROWS_PART);
      end
    end
    doorbell(ROWS_PART);
    wait_commands();
    repeat (4 * FRAME) @(posedge clk);
    rows_count_on = 1'b0;
    race_rate(what);
    $display("MEASURE %s: %0d commands on the moved leaves", what, commands);
    rows_feed_on = 1'b0;
    @(negedge clk);
    wait_lookups();
    for (int l = 0; l < LANES; l++) begin
      for (int f = 0; f < 2; f++) begin
        if (rows_reads[l][f] == 0) continue;
        $display("MEASURE %s: lane %0d %s leaves, %0d lookup reads, %0d in back-to-back cycles, of which %0d change 64-word block, %0d 256-word block, %0d 2048-word block",
                 what, l, f != 0 ? "IPv6" : "IPv4", rows_reads[l][f], rows_pairs[l][f],
                 rows_changed[l][f][0], rows_changed[l][f][1], rows_changed[l][f][2]);
        // At least three in four back-to-back reads change the deepest
        // block, where the phase runs one family alone
        if (families == 2) continue;
        if (rows_pairs[l][f] < 100 || rows_changed[l][f][2] * 4 < rows_pairs[l][f] * 3) begin
          fail($sformatf("%s: lane %0d family %0d, %0d of %0d back-to-back leaf reads change 2048-word block",
                         what, l, f, rows_changed[l][f][2], rows_pairs[l][f]));
        end else begin
          pass();
        end
      end
    end
  endtask

  task automatic test_lookup_rows();
    int unsigned vrfs[$];
    int unsigned blocks[2];
    start_test();
    pairs_checked = 0;
    for (int f = 0; f < 2; f++) begin
      rows_leaves[f].delete();
      rows_seen_block[f].delete();
    end

    // Leaves spread from word 0 to the top rows of each memory
    for (int f = 0; f < 2; f++) begin
      int unsigned span = depth(CFG, 1'(f), LAST_STAGE) - ROWS_TOP_KEEP;
      for (int unsigned i = 0; i < ROWS_PER_FAMILY; i++) begin
        int unsigned vrf = ROWS_VRF + i;
        int unsigned word = (i * span) / ROWS_PER_FAMILY + $urandom_range(span / ROWS_PER_FAMILY - 1);
        rows_place(1'(f), vrf, word);
        if (f == 0) vrfs.push_back(vrf);
      end
    end
    for (int f = 0; f < 2; f++) begin
      string placed = "";
      for (int i = 0; i < rows_leaves[f].size(); i++) begin
        placed = {placed, $sformatf(" %0d", rows_leaves[f][i].word)};
      end
      note($sformatf("%s root leaves at words%s", f != 0 ? "IPv6" : "IPv4", placed));
    end
    quiet_sweep(vrfs, 4);

    // IPv4 alone, IPv6 alone, then both, each with commands on the leaves
    pair_check_on = 1'b1;
    rows_phase("lookup_rows IPv4", 0, 5000);
    rows_phase("lookup_rows IPv6", 1, 5000);
    rows_phase("lookup_rows both families", 2, 4000);
    pair_check_on = 1'b0;
    for (int f = 0; f < 2; f++) begin
      blocks[f] = rows_seen_block[f].num();
      $display("MEASURE lookup_rows: %s lookups read %0d of the %0d 2048-word blocks of the leaf memory",
               f != 0 ? "IPv6" : "IPv4", blocks[f], (depth(CFG, 1'(f), LAST_STAGE) + 2047) / 2048);
      if (blocks[f] < (depth(CFG, 1'(f), LAST_STAGE) - ROWS_TOP_KEEP) / 2048) begin
        fail($sformatf("family %0d: lookups read only %0d 2048-word blocks", f, blocks[f]));
      end
    end
    sweep(vrfs, 4);
  endtask

  // ==========================================================================
  // UPDATES ON ENTRY BOUNDARIES
  // Routes are drawn in a small block of each family's space so that many
  // share endpoints: a route starting right after another ends, ending right
  // before another starts, sharing a start or an end, or nested. Short
  // routes cover many leaves and are walked, and IPv6 routes longer than
  // /64 go to the overflow table beside the tree entries they share. The table
  // grows until its leaves split up to a root two levels high and is then
  // deleted whole, which merges and borrows back down to an empty tree.
  // Each command runs alone, and while it runs both lanes look up at full
  // rate the keys on, one below and one above every endpoint of the
  // command's route and of its neighbours, and the first and last entries
  // of every leaf, so that lookups of those keys meet every write wave. The
  // testbench judges each answer against the table before and after the
  // command by the command's fetch and the first beat of its completion.
  localparam int unsigned EDGE_VRF = 30;
  localparam int unsigned EDGE_PART = 0;
  localparam int unsigned EDGE_ROUTES[2] = '{70, 50};
  localparam int unsigned EDGE_NEAR = 6;  // neighbouring routes whose endpoints are looked up

  function automatic int unsigned edge_bits(logic family);
    return family ? V6_TREE_BITS : V4_BITS;
  endfunction

  // Block of the family's space that the routes are drawn in: a /16 for
  // IPv4 and a /40 for IPv6, with lengths from 8 to 16 bits below it.
  function automatic int unsigned edge_block_len(logic family);
    return family ? 40 : 16;
  endfunction

  function automatic addr_t edge_block(logic family, int unsigned vrf);
    if (family == FAM_V4) return to_addr(FAM_V4, ip4(10, 40 + vrf % 64, 0, 0));
    return {16'h2001, 16'h0db8, 8'(vrf), 88'd0};
  endfunction

  function automatic addr_t edge_size(logic family, int unsigned len);
    return addr_t'(1) << (128 - len);
  endfunction

  // Number of trailing zero bits of an address within the family's tree
  // bits, that is the shortest length whose block can start there.
  function automatic int unsigned edge_align(logic family, addr_t address);
    int unsigned bits = edge_bits(family);
    for (int unsigned len = 1; len <= bits; len++) begin
      if ((address & ~len_mask(len)) == '0) return len;
    end
    return bits;
  endfunction

  function automatic bit edge_inside(logic family, int unsigned vrf, addr_t prefix, int unsigned len);
    return len >= edge_block_len(family) + 1 && len <= family_bits(family) &&
        contains(edge_block(family, vrf), edge_block_len(family), prefix);
  endfunction

  // A new route that shares an endpoint with a route of the table where it
  // can, else a random one in the block.
  function automatic void edge_route(logic family, int unsigned vrf, output addr_t prefix,
                                     output int unsigned len);
    hem_ref_table t = model.get_table(vrf, family);
    int unsigned bits = edge_bits(family);
    int unsigned low = edge_block_len(family) + 8;
    for (int unsigned attempt = 0; attempt < 50; attempt++) begin
      int unsigned kind = (t.size() == 0) ? 0 : $urandom_range(7);
      route_key_t key;
      addr_t start;
      addr_t last;
      int unsigned key_len;
      len = $urandom_range(bits, low);
      prefix = (edge_block(family, vrf) | (gen.random_address(family) &
                                           ~len_mask(edge_block_len(family)))) & len_mask(len);
      if (kind != 0) begin
        key = t.pick();
        key_len = int'(key[LEN_W+127:128]);
        start = key[127:0];
        last = route_end(family, start, key_len);
        case (kind)
          1: begin  // starts right after it
            prefix = last + family_step(family);
            if (edge_align(family, prefix) > len) len = edge_align(family, prefix);
          end
          2: begin  // ends right before it
            if (edge_align(family, start) > len) len = edge_align(family, start);
            prefix = start - edge_size(family, len);
          end
          3: begin  // same start, another length
            if (len < edge_align(family, start)) len = edge_align(family, start);
          end
          4: begin  // same end, nested
            if (len <= key_len) len = key_len + 1;
            if (len > bits) len = bits;
            prefix = (last - edge_size(family, len) + family_step(family)) & len_mask(len);
          end
          5: begin  // inside it
            if (len <= key_len) len = key_len + 1;
            if (len > bits) len = bits;
            prefix = (start | (gen.random_address(family) & ~len_mask(key_len))) & len_mask(len);
          end
          6: begin  // covering many leaves, so that its range is walked
            len = $urandom_range(edge_block_len(family) + 6, edge_block_len(family) + 2);
          end
          default: begin  // an IPv6 route longer than /64 at a start of the table
            if (family == FAM_V6) begin
              len = $urandom_range(V6_BITS, V6_TREE_BITS + 1);
              prefix = (start | (gen.random_address(family) & ~len_mask(V6_TREE_BITS))) &
                  len_mask(len);
            end
          end
        endcase
        prefix = prefix & len_mask(len);
      end
      if (edge_inside(family, vrf, prefix, len) && !t.routes.exists(t.key_of(prefix, len))) return;
    end
    len = 0;
  endfunction

  // Keys around the endpoints of a route and of its neighbours by start
  // address, and around the first and last entries of every leaf.
  function automatic void edge_keys(logic family, int unsigned vrf, addr_t prefix, int unsigned len,
                                    tree_shape_t shape);
    hem_ref_table t = model.get_table(vrf, family);
    route_key_t nearby[$];
    focus_keys.delete();
    wide_keys.delete();
    focus_around(focus_keys, vrf, family, prefix);
    focus_around(focus_keys, vrf, family, route_end(family, prefix, len));
    focus_around(focus_keys, vrf, family, route_end(family, prefix, len) + family_step(family));
    foreach (t.routes[key]) nearby.push_back(key);
    nearby.sort(x) with ((x[127:0] > prefix) ? x[127:0] - prefix : prefix - x[127:0]);
    foreach (nearby[i]) begin
      addr_t start = nearby[i][127:0];
      addr_t last = route_end(family, start, int'(nearby[i][LEN_W+127:128]));
      if (i >= EDGE_NEAR) break;
      focus_around(focus_keys, vrf, family, start);
      focus_around(focus_keys, vrf, family, last);
      focus_around(focus_keys, vrf, family, last + family_step(family));
    end
    for (int i = 0; i < shape.nodes[LAST_STAGE].size(); i++) begin
      focus_around(wide_keys, vrf, family, tree_to_addr(family, key_addr(shape.nodes[LAST_STAGE][i].first)));
      focus_around(wide_keys, vrf, family, tree_to_addr(family, key_addr(shape.nodes[LAST_STAGE][i].last)));
    end
  endfunction

  task automatic edge_command(logic family, int unsigned vrf, hem_cmd_t cmd,
                              ref tree_shape_t shape);
    tree_shape_t new_shape;
    edge_keys(family, vrf, to_addr(family, cmd.prefix), int'(cmd.len), shape);
    repeat (2 * FRAME) @(posedge clk);
    submit(EDGE_PART, cmd);
    wait_stored(EDGE_PART);
    repeat (2 * LATENCY) @(posedge clk);
    check_tree(vrf, family, new_shape);
    classify(family, cmd.opcode == OP_DELETE, shape, new_shape);
    shape = new_shape;
    if (last_status[EDGE_PART] != ST_SUCCESS) begin
      fail($sformatf("%s completed with status %0d", cmd_str(cmd), last_status[EDGE_PART]));
    end
  endtask

  task automatic edge_family(logic family, int unsigned vrf);
    hem_ref_table t;
    tree_shape_t  shape;
    route_key_t   routes[$];
    string        name = family ? "IPv6" : "IPv4";
    int unsigned  covering = 0;
    int unsigned  overflow = 0;
    check_tree(vrf, family, shape);
    for (int unsigned n = 0; n < EDGE_ROUTES[family]; n++) begin
      addr_t       prefix;
      int unsigned len;
      edge_route(family, vrf, prefix, len);
      if (len == 0) continue;
      if (len <= edge_block_len(family) + 6) covering++;
      if (len > edge_bits(family)) overflow++;
      edge_command(family, vrf, gen.make_cmd(OP_INSERT, family, vrf, to_key(family, prefix, '0),
                                             len, 20'($urandom)), shape);
      // Now and then a replace of a route of the table
      if (n % 10 == 9) begin
        route_key_t key;
        t = model.get_table(vrf, family);
        key = t.pick();
        edge_command(family, vrf, gen.make_cmd(OP_INSERT, family, vrf, to_key(family, key[127:0], '0),
                                               int'(key[LEN_W+127:128]), 20'($urandom)), shape);
      end
    end
    note($sformatf("%s table of %0d routes, root at stage %0d, %0d leaves", name,
                   model.get_table(vrf, family).size(), shape.root_stage,
                   shape.nodes[LAST_STAGE].size()));
    $display("MEASURE update_edges %s: %0d covering routes and %0d overflow routes inserted",
             name, covering, overflow);
    if (covering == 0 || (family == FAM_V6 && overflow == 0)) begin
      fail($sformatf("%s: no covering or no overflow route drawn", name));
    end
    t = model.get_table(vrf, family);
    foreach (t.routes[key]) routes.push_back(key);
    routes.shuffle();
    foreach (routes[i]) begin
      edge_command(family, vrf, gen.make_cmd(OP_DELETE, family, vrf, to_key(family, routes[i][127:0], '0),
                                             int'(routes[i][LEN_W+127:128]), 20'h0), shape);
    end
    if (shape.root_stage >= 0) fail($sformatf("%s root still valid after every route was deleted", name));
    $display("MEASURE update_edges %s: %0d leaf splits, %0d leaf merges, %0d borrows, %0d splits above the leaves, %0d root splits, %0d root shrinks",
             name, ev_split[family][LAST_STAGE], ev_merge[family][LAST_STAGE],
             ev_borrow_left[family][LAST_STAGE] + ev_borrow_right[family][LAST_STAGE],
             ev_split[family][LAST_STAGE-1], ev_root_split[family], ev_root_shrink[family]);
    if (ev_split[family][LAST_STAGE] < 4 || ev_merge[family][LAST_STAGE] < 2 ||
        ev_root_split[family] < 1 || ev_root_shrink[family] < 1) begin
      fail($sformatf("%s: the table did not split and merge its leaves and root as planned", name));
    end else begin
      pass();
    end
  endtask

  task automatic test_update_edges();
    start_test();
    pairs_checked = 0;
    focus_pct = 75;
    pair_check_on = 1'b1;
    feed_start();
    repeat (2 * LATENCY) @(posedge clk);
    measure_start();
    edge_family(FAM_V4, EDGE_VRF);
    edge_family(FAM_V6, EDGE_VRF + 1);
    race_rate("update_edges, lookups on entry boundaries around every write");
    feed_stop();
    pair_check_on = 1'b0;
    focus_keys.delete();
    wide_keys.delete();
    focus_pct = 70;
    wait_commands();
    check_words("with both trees emptied");
  endtask

  initial begin
    automatic int unsigned number = race_number("scrub_race");
    forever begin
      wait (test_go == number);
      test_scrub_race();
      test_go = 0;
    end
  end

  initial begin
    automatic int unsigned number = race_number("lookup_rows");
    forever begin
      wait (test_go == number);
      test_lookup_rows();
      test_go = 0;
    end
  end

  initial begin
    automatic int unsigned number = race_number("update_edges");
    forever begin
      wait (test_go == number);
      test_update_edges();
      test_go = 0;
    end
  end
