  // GRANT BOUND WITH WRITE-BACKS AND THE HOST PATH UNDER STRESS
  localparam int unsigned CHECK_TEST_BASE = 10000;

  string check_tests[$] = '{"scrub_grant_writeback", "host_stress"};

  // Dispatch number of a test of this list, 0 when it is not one
  function automatic int unsigned check_number(string name);
    foreach (check_tests[i]) if (check_tests[i] == name) return CHECK_TEST_BASE + i + 1;
    return 0;
  endfunction

  // GRANT WAITS
  // Every command of the watched partitions is timed from the later of its
  // read data and the previous completion of its partition, the earliest
  // cycle in which it can be eligible, to its own completion. The grant
  // bound plus the partition's own longest step must cover that time, with
  // host cycles added for the completion write.
  localparam int unsigned WATCH_HOST_CYCLES = 300;

  bit              watch_on = 1'b0;
  bit              watch_seen[longint unsigned];  // by cookie
  hem_ref_cmd      watch_cmds[PARTS][$];
  longint unsigned watch_last_done[PARTS];
  longint unsigned watch_limit = 0;  // cycles, 0 for no check
  int              watch_waits[PARTS][$];
  int unsigned     watch_over[PARTS];

  function automatic void watch_start(longint unsigned limit);
    watch_seen.delete();
    for (int p = 0; p < PARTS; p++) begin
      watch_cmds[p].delete();
      watch_waits[p].delete();
      watch_last_done[p] = 0;
      watch_over[p] = 0;
    end
    watch_limit = limit;
    watch_on = 1'b1;
  endfunction

  always @(posedge clk) begin
    if (watch_on && rst_n) begin
      for (int p = 0; p < PARTS; p++) begin
        for (int i = 0; i < submitted[p].size(); i++) begin
          if (!watch_seen.exists(submitted[p][i].cmd.cookie)) begin
            watch_seen[submitted[p][i].cmd.cookie] = 1'b1;
            watch_cmds[p].push_back(submitted[p][i]);
          end
        end
        while (watch_cmds[p].size() != 0 && watch_cmds[p][0].done_cycle != 0) begin
          automatic hem_ref_cmd record = watch_cmds[p].pop_front();
          automatic longint unsigned ready = record.read_ok ? record.data_cycle :
              record.doorbell_cycle;
          automatic longint unsigned start = (watch_last_done[p] > ready) ? watch_last_done[p] :
              ready;
          automatic int waited = int'(record.done_cycle - start);
          watch_last_done[p] = record.done_cycle;
          watch_waits[p].push_back(waited);
          if (watch_limit != 0 && waited > watch_limit) begin
            watch_over[p]++;
            fail($sformatf("partition %0d: %s completed %0d cycles after it could be eligible, bound %0d",
                           p, cmd_str(record.cmd), waited, watch_limit));
          end
        end
      end
    end
  end

  // GRANT BOUND TERMS
  // From the specification (Partitions, the grant bound, and Scrubbing):
  // C = max(B + 84, 124) frames without uncorrectable words, C_N the longest
  // step with the scrubber's frames, R = ceil(C_N * M / w) round starts, and
  // the grant within (Q * (R + 1) + 1) * (C_N + 1) frames, after which the
  // partition's own step takes at most C_N frames.
  localparam int unsigned CHECK_CHUNK = 16;  // WALK_CHUNK.FRAMES after reset

  function automatic longint unsigned check_step(int unsigned chunk);
    longint unsigned b = (chunk == 0) ? 1 : chunk;
    return (b + 84 > 124) ? b + 84 : 124;
  endfunction

  function automatic longint unsigned check_step_scrub(int unsigned period, int unsigned chunk);
    longint unsigned c = check_step(chunk);
    if (period == 0) return 2 * c + 1;
    if (period == 2) return 3 * c + 3;
    return 2 * c + 3;
  endfunction

  function automatic longint unsigned check_bound_cycles(int unsigned period, int unsigned weight,
                                                         int unsigned max_weight,
                                                         int unsigned others);
    longint unsigned step = check_step_scrub(period, CHECK_CHUNK);
    longint unsigned w = (weight == 0) ? 1 : weight;
    longint unsigned m = (max_weight == 0) ? 1 : max_weight;
    longint unsigned rounds = (step * m + w - 1) / w;
    longint unsigned frames = (longint'(others) * (rounds + 1) + 1) * (step + 1) + step;
    return FRAME * frames + WATCH_HOST_CYCLES;
  endfunction

  // Write-backs that one longest step can lose to the scrubber: C_N less the
  // step's own C frames and, at the shortest period, the scrubber's own
  // frames, which match the step's frames one for one.
  function automatic int unsigned check_writebacks(int unsigned period);
    longint unsigned c = check_step(CHECK_CHUNK);
    longint unsigned cn = check_step_scrub(period, CHECK_CHUNK);
    return int'((period == 2) ? cn - 2 * c : cn - c);
  endfunction

  // PLANTED WORDS
  // Each planted VRF holds one IPv4 route in a root leaf. The flip is forced
  // on the first leaf write of its insert, in lane 0's copy, lane 1's or
  // both, so the leaf holds a single-bit error that the scrubber corrects.
  localparam int unsigned WB_FIRST_VRF = 0;
  localparam int unsigned WB_PARTS[3] = '{1, 2, 3};  // flooder, then two timed partitions
  localparam int unsigned WB_STREAM_VRF = 200;
  localparam int unsigned WB_LEAD_WORDS = 400;  // scrub reads left before the first planted word
  localparam longint unsigned WB_RUN_LIMIT = 1500000;  // cycles for the scrubber to find them

  bit          wb_on = 1'b0;
  int unsigned wb_words[$];  // planted leaf words
  int unsigned wb_copies = 0;  // copies holding a flip

  function automatic logic [KEY_W-1:0] wb_prefix(int unsigned vrf);
    return ip4(172, 16 + vrf / 256, vrf % 256, 0);
  endfunction

  task automatic wb_plant(int unsigned vrf, int unsigned lane, output bit planted);
    int unsigned hits_before = inject_hits;
    hem_root_t root;
    inject_arm(TARGET_NODE, lane, LAST_STAGE, int'(FAM_V4), 1'b1, 0, 1);
    ins(0, vrf, FAM_V4, wb_prefix(vrf), 24, 20'(20'h3A000 + vrf));
    wait_commands();
    inject.armed = 1'b0;
    root = root_of(0, vrf, FAM_V4);
    planted = inject_hits == hits_before + 1 && root.valid && root.stage == LAST_STAGE &&
        int'(root.ptr) == inject_hit_address;
    if (!planted) begin
      fail($sformatf("vrf %0d: no flip planted in its root leaf (%0d hits, root 0x%h, flipped word %0d)",
                     vrf, inject_hits - hits_before, root, inject_hit_address));
    end else begin
      wb_words.push_back(root.ptr);
      wb_copies += (lane == BOTH_LANES) ? 2 : 1;
    end
  endtask

  task automatic wb_timed(int unsigned p, int unsigned vrf);
    int unsigned i = 0;
    while (wb_on) begin
      logic [KEY_W-1:0] prefix = ip4(20, p, (i / 2) % 64, 0);
      if (i % 2 == 0) ins(p, vrf, FAM_V4, prefix, 24, 20'(i + 7));
      else del(p, vrf, FAM_V4, prefix, 24);
      while (sw_queue[p].size() != 0 || submitted[p].size() != 0) begin
        @(posedge clk);
        kick();
      end
      i++;
      repeat ($urandom_range(20)) @(posedge clk);
    end
  endtask

  // Scrub frames from the start of a pass to a word of the IPv4 leaf
  // memory with the engine idle: one frame per word and two per change of
  // memory, in the order of the specification (Scrubbing).
  function automatic longint unsigned wb_frames_to_leaf(int unsigned word);
    longint unsigned frames = 0;
    for (int unsigned s = 0; s < LAST_STAGE; s++) begin
      if (has_memory(CFG, FAM_V4, s)) frames += depth(CFG, FAM_V4, s) + 2;
    end
    return frames + word;
  endfunction

  task automatic wb_phase(int unsigned written, int unsigned stored);
    int unsigned   planted_count = check_writebacks(stored);
    int unsigned   vrfs[$];
    int unsigned   lanes[3] = '{0, 1, BOTH_LANES};
    longint unsigned bound = check_bound_cycles(stored, 1, 1, $size(WB_PARTS) - 1);
    longint unsigned lead;
    longint unsigned start;
    longint unsigned busy_start;
    scrub_counts_t at_enable;
    scrub_counts_t at_busy;
    scrub_counts_t after;
    logic   [31:0] data;
    logic   [31:0] lookups_corrected;
    bit            planted;
    int unsigned   first_word;

    start_test();
    ecc_setup();
    wb_words.delete();
    wb_copies = 0;
    note($sformatf("SCRUB_PERIOD written %0d, specified as %0d: %0d planted words, grant bound %0d cycles",
                   written, stored, planted_count, bound));

    // Stream VRFs first, so that the planted leaves are taken in a row
    foreach (WB_PARTS[i]) begin
      map_vrf(WB_STREAM_VRF + i, WB_PARTS[i], 1'b1);
      ins(WB_PARTS[i], WB_STREAM_VRF + i, FAM_V4, ip4(10, 200, 0, 0), 16, 20'(20'h3B000 + i));
      vrfs.push_back(WB_STREAM_VRF + i);
    end
    wait_commands();
    for (int unsigned k = 0; k < planted_count; k++) begin
      wb_plant(WB_FIRST_VRF + k, lanes[k%3], planted);
      if (!planted) return;
      vrfs.push_back(WB_FIRST_VRF + k);
    end
    wb_words.sort();
    first_word = wb_words[0];
    note($sformatf("%0d copies flipped in leaf words %0d to %0d", wb_copies, wb_words[0],
                   wb_words[$]));

    // Every flip is seen by lookups on its lane before the scrub
    reg_write(REG_ECC_CORRECTED, 32'h0);
    quiet_sweep(vrfs, 2);
    reg_read(REG_ECC_CORRECTED, lookups_corrected);
    if (lookups_corrected < planted_count) begin
      fail($sformatf("lookups corrected %0d words before the scrub, %0d were planted",
                     lookups_corrected, planted_count));
    end else begin
      pass();
    end
    scrub_counts(at_enable);
    if (at_enable != '0) begin
      fail($sformatf("scrub counts 0x%h before the scrubber was enabled", at_enable));
    end

    // The scrubber walks the upper levels with the engine idle, and the
    // streams start before it reaches the planted words
    reg_write(REG_SCRUB_PERIOD, written);
    reg_expect(REG_SCRUB_PERIOD, stored, 32'hFF, $sformatf("SCRUB_PERIOD after a write of %0d",
                                                           written));
    gen.traffic_vrfs = vrfs;
    traffic_on = 1'b1;
    lead = wb_frames_to_leaf(first_word);
    reg_write(REG_SCRUB_CTRL, SCRUB_ENABLE);
    if (lead > WB_LEAD_WORDS) begin
      repeat (int'(FRAME * (lead - WB_LEAD_WORDS))) @(posedge clk);
    end
    scrub_counts(at_busy);

    busy_start = cyc;
    watch_start(bound);
    wb_on = 1'b1;
    flood_on = 1'b1;
    fork
      flood(WB_PARTS[0], WB_STREAM_VRF);
      wb_timed(WB_PARTS[1], WB_STREAM_VRF + 1);
      wb_timed(WB_PARTS[2], WB_STREAM_VRF + 2);
    join_none
    if (at_busy.corrected != 0) begin
      fail($sformatf("%0d copies corrected before the engine was busy (first planted word %0d, %0d frames into the pass)",
                     at_busy.corrected, first_word, lead));
    end

    // Until every flip is corrected
    start = cyc;
    do begin
      repeat (2000) @(posedge clk);
      kick();
      reg_read(REG_SCRUB_CORRECTED, data);
    end while (data < wb_copies && cyc - start < WB_RUN_LIMIT);
    repeat (2000) @(posedge clk);
    wb_on = 1'b0;
    flood_on = 1'b0;
    wait_commands(400000);
    watch_on = 1'b0;
    traffic_on = 1'b0;
    wait_lookups();
    reg_write(REG_SCRUB_CTRL, 32'h0);
    repeat (20 * FRAME) @(posedge clk);
    scrub_counts(after);

    // Counts of the scrubber and the logs
    $display("MEASURE scrub_grant_writeback: SCRUB_PERIOD %0d, %0d words planted (%0d copies), corrected %0d, uncorrectable %0d, lost %0d, dropped %0d, in %0d cycles of streams",
             stored, planted_count, wb_copies, after.corrected, after.uncorrectable, after.lost,
             after.dropped, cyc - busy_start);
    if (after.corrected != wb_copies || after.uncorrectable != 0 || after.lost != 0 ||
        after.dropped != 0) begin
      fail($sformatf("SCRUB_PERIOD %0d: scrubber counts corrected %0d uncorrectable %0d lost %0d dropped %0d, expected %0d 0 0 0",
                     stored, after.corrected, after.uncorrectable, after.lost, after.dropped,
                     wb_copies));
    end else begin
      pass();
    end
    reg_expect(REG_SCRUB_LOG, 32'h0, 32'hFFFF_FFFF, "SCRUB_LOG after correctable errors only");
    reg_expect(REG_ECC_LOG_STATUS, 32'h0, 32'h3, "ECC_LOG_STATUS after correctable errors only");
    reg_expect(REG_IRQ_STATUS, 32'h0, IRQ_ECC | IRQ_SCRUB, "IRQ_STATUS ECC and SCRUB");

    // Written back in both copies: no lookup corrects a planted word now
    reg_write(REG_ECC_CORRECTED, 32'h0);
    quiet_sweep(vrfs, 2);
    reg_read(REG_ECC_CORRECTED, data);
    if (data != 0) begin
      fail($sformatf("SCRUB_PERIOD %0d: lookups still corrected %0d words after the scrub",
                     stored, data));
    end else begin
      pass();
    end

    // Every grant within the bound
    foreach (WB_PARTS[i]) begin
      automatic int unsigned p = WB_PARTS[i];
      automatic int values[$] = watch_waits[p];
      $display("MEASURE scrub_grant_writeback: SCRUB_PERIOD %0d, partition %0d, %0d commands, longest %0d cycles from eligible to completion, median %0d, bound %0d, %0d over",
               stored, p, values.size(), (values.size() != 0) ? percentile(values, 100) : 0,
               (values.size() != 0) ? percentile(values, 50) : 0, bound, watch_over[p]);
      $display("TARGET scrub_grant_writeback SCRUB_PERIOD %0d partition %0d: every command within the grant bound (%s)",
               stored, p, target_text(watch_over[p] == 0 && values.size() != 0));
      if (values.size() == 0) begin
        fail($sformatf("SCRUB_PERIOD %0d, partition %0d: no command completed", stored, p));
      end else begin
        pass();
      end
    end
  endtask

  task automatic test_scrub_grant_writeback();
    wb_phase(1, 2);
    wb_phase(0, 0);
  endtask

  // HOST PATH UNDER STRESS
  // Every partition posts a random mix of commands on VRFs of its own at a
  // host round trip of 200 +-50 cycles with ready gaps: inserts and deletes
  // in tables that grow past one leaf and shrink again, covering routes and
  // replaces that walk, default and overflow routes. Now and then a beat of
  // a command read is answered with SLVERR, and software restarts the
  // partition once it has stopped. Now and then a VRF is emptied and mapped
  // to another partition. Lookups run on both lanes all along.
  localparam int unsigned STRESS_VRFS_PER_PART = 4;
  localparam int unsigned STRESS_FIRST_VRF = 16;
  localparam int unsigned STRESS_PHASE_COMMANDS = 150;  // per partition and phase
  localparam int unsigned STRESS_QUEUE = 6;  // software queue kept per partition
  localparam int unsigned STRESS_ERROR_GAP = 3000;  // mean cycles between read errors
  localparam longint unsigned STRESS_LIMIT = 6000000;  // cycles of the whole test
  localparam int unsigned STRESS_STALL = 150000;  // cycles a partition may go without a completion

  typedef enum int unsigned {
    STRESS_GROW,
    STRESS_MIXED,
    STRESS_SHRINK
  } stress_phase_e;

  stress_phase_e stress_phase;
  bit            stress_on = 1'b0;  // generators, errors and moves
  bit            stress_threads_on = 1'b0;
  bit            stress_moving[int unsigned];  // VRFs taking no new command
  int unsigned   stress_owned[PARTS][$];
  int unsigned   stress_made[PARTS];
  int unsigned   stress_errors_base = 0;  // beat errors given before the test
  int unsigned   stress_restarts = 0;
  int unsigned   stress_moves = 0;
  int unsigned   stress_refusals = 0;
  int unsigned   stress_kinds[string];
  longint unsigned stress_start;

  function automatic void stress_count(string kind);
    if (stress_kinds.exists(kind)) stress_kinds[kind]++;
    else stress_kinds[kind] = 1;
  endfunction

  // Routes of a VRF cluster in 10.0.0.0/8 and 2001:db8::/32, so that short
  // routes cover many and their walks cross leaves.
  function automatic addr_t stress_address(logic family);
    if (family == FAM_V4) return {8'd10, 8'($urandom_range(15)), 16'($urandom), 96'd0};
    return {32'h2001_0DB8, 8'd0, 8'($urandom_range(15)), 16'($urandom), $urandom, $urandom};
  endfunction

  function automatic hem_cmd_t stress_cmd(int unsigned vrf);
    logic family = ($urandom_range(99) < 60) ? FAM_V6 : FAM_V4;
    hem_ref_table t = model.get_table(vrf, family);
    int unsigned insert_pct;
    int unsigned roll = $urandom_range(99);
    int unsigned len;
    addr_t address = stress_address(family);
    case (stress_phase)
      STRESS_GROW: insert_pct = 85;
      STRESS_MIXED: insert_pct = (t.size() > 40) ? 35 : 60;
      default: insert_pct = 20;
    endcase

    if (t.size() != 0 && $urandom_range(99) >= insert_pct) begin
      route_key_t key = t.pick();
      stress_count("delete");
      return gen.make_cmd(OP_DELETE, family, vrf, to_key(family, key[127:0], '0),
                          int'(key[LEN_W+127:128]), 20'h0);
    end
    if (t.size() != 0 && roll < 6) begin
      route_key_t key = t.pick();
      stress_count("replace");
      return gen.make_cmd(OP_INSERT, family, vrf, to_key(family, key[127:0], '0),
                          int'(key[LEN_W+127:128]), 20'($urandom));
    end
    if (roll < 16) begin
      len = (family == FAM_V4) ? $urandom_range(12, 8) : $urandom_range(40, 16);
      stress_count("covering insert");
    end else if (roll < 19) begin
      len = 0;
      stress_count("default insert");
    end else if (roll < 22 && family == FAM_V6) begin
      len = $urandom_range(128, 65);
      stress_count("overflow insert");
    end else begin
      len = (family == FAM_V4) ? (($urandom_range(19) == 0) ? $urandom_range(32, 25) :
          $urandom_range(24, 16)) : $urandom_range(64, 41);
      stress_count("insert");
    end
    return gen.make_cmd(OP_INSERT, family, vrf, to_key(family, address & len_mask(len), '0), len,
                        20'($urandom));
  endfunction

  function automatic bit stress_vrf_busy(int unsigned vrf);
    for (int p = 0; p < PARTS; p++) begin
      for (int i = 0; i < sw_queue[p].size(); i++) begin
        if (sw_queue[p][i].command && sw_queue[p][i].cmd.vrf == vrf) return 1'b1;
      end
      for (int i = 0; i < submitted[p].size(); i++) if (submitted[p][i].cmd.vrf == vrf) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic stress_post(int unsigned p, hem_cmd_t cmd);
    submit(p, cmd, $urandom_range(2) == 0);
    if ($urandom_range(3) == 0) doorbell(p);
  endtask

  task automatic stress_generator(int unsigned p);
    while (stress_on) begin
      int unsigned choices[$];
      while (stress_on && sw_queue[p].size() >= STRESS_QUEUE) @(posedge clk);
      if (!stress_on) break;
      for (int i = 0; i < stress_owned[p].size(); i++) begin
        if (!stress_moving.exists(stress_owned[p][i])) choices.push_back(stress_owned[p][i]);
      end
      if (choices.size() == 0 || stress_made[p] >= STRESS_PHASE_COMMANDS) begin
        if (sw_queue[p].size() == 0 && submitted[p].size() != 0 && !submitted[p][$].rung) begin
          doorbell(p);
        end
        repeat (100) @(posedge clk);
        continue;
      end
      stress_post(p, stress_cmd(choices[$urandom_range(choices.size() - 1)]));
      stress_made[p]++;
      repeat ($urandom_range(60)) @(posedge clk);
    end
    doorbell(p);
  endtask

  // A read error on one beat of the next command that software writes to a
  // partition's ring, with the partition chosen at random.
  function automatic bit stress_error_open();
    return u_mem.beat_err_armed ||
        stress_restarts != u_mem.beat_errors_given - stress_errors_base;
  endfunction

  task automatic stress_errors_thread();
    while (stress_threads_on) begin
      int unsigned p = $urandom_range(PARTS - 1);
      int unsigned beat = $urandom_range(1);
      repeat ($urandom_range(2 * STRESS_ERROR_GAP)) @(posedge clk);
      if (!stress_on || stress_error_open()) continue;
      u_mem.arm_read_beat_error(cmd_base[p] + 64'(32 * sw_cmd_prod[p] + 16 * beat));
    end
  endtask

  // Software finds a stopped ring, checks where it stopped and restarts it.
  // Reads still in flight at the stop are given time to deliver, so that
  // the testbench knows every command read whole.
  task automatic stress_restarts_thread();
    logic [31:0] stopped;
    logic [31:0] data;
    while (stress_threads_on) begin
      repeat (400) @(posedge clk);
      reg_read(REG_RING_STOPPED, stopped);
      if (stopped[PARTS-1:0] == '0) continue;
      repeat (2 * (HOST_READ_LATENCY + HOST_JITTER)) @(posedge clk);
      for (int p = 0; p < PARTS; p++) begin
        int first = -1;
        if (!stopped[p]) continue;
        for (int i = 0; i < submitted[p].size(); i++) begin
          if (first < 0 && !submitted[p][i].read_ok) first = int'(submitted[p][i].index);
        end
        reg_read(preg(p, P_CMD_CONS), data);
        if (first < 0 || int'(data[15:0]) != first) begin
          fail($sformatf("partition %0d stopped with CMD_CONS %0d, the first command not read whole is at %0d",
                         p, data[15:0], first));
        end else begin
          pass();
        end
        reg_expect(preg(p, P_STATUS), 32'h5, 32'h7, $sformatf(
                   "partition %0d STATUS after a read error (STOPPED, SLVERR)", p));
        reg_write(REG_IRQ_STATUS, IRQ_RING_ERROR);
        reg_write(preg(p, P_CTRL), CTRL_ENABLE | CTRL_RESTART);
        reg_expect(preg(p, P_STATUS), 32'h0, 32'h1, $sformatf(
                   "partition %0d STATUS.STOPPED after the restart", p));
        stress_restarts++;
      end
    end
  endtask

  // Empties a VRF through its partition and maps it to the next one. A map
  // write of another VRF that holds routes is refused on the way.
  task automatic stress_move(int unsigned vrf, int unsigned from, int unsigned to);
    int unsigned keep = 0;
    stress_moving[vrf] = 1'b1;
    while (stress_vrf_busy(vrf)) begin
      @(posedge clk);
      kick();
    end
    for (int f = 0; f < 2; f++) begin
      hem_ref_table t = model.get_table(vrf, 1'(f));
      foreach (t.routes[key]) begin
        stress_post(from, gen.make_cmd(OP_DELETE, 1'(f), vrf, to_key(1'(f), key[127:0], '0),
                                       int'(key[LEN_W+127:128]), 20'h0));
      end
    end
    doorbell(from);
    while (stress_vrf_busy(vrf)) begin
      @(posedge clk);
      kick();
    end
    if (!model.vrf_empty(vrf)) begin
      fail($sformatf("vrf %0d holds routes after every route was deleted", vrf));
      stress_moving.delete(vrf);
      return;
    end

    // A VRF with routes and nothing queued is refused
    for (int i = 0; i < stress_owned[from].size(); i++) begin
      automatic int unsigned other = stress_owned[from][i];
      if (other != vrf && !stress_moving.exists(other) && !model.vrf_empty(other)) begin
        stress_moving[other] = 1'b1;
        while (stress_vrf_busy(other)) @(posedge clk);
        if (!model.vrf_empty(other)) begin
          map_vrf(other, to, 1'b0);
          stress_refusals++;
        end
        stress_moving.delete(other);
        break;
      end
    end

    map_vrf(vrf, to, 1'b1);
    for (int i = 0; i < stress_owned[from].size(); i++) begin
      if (stress_owned[from][i] == vrf) keep = i;
    end
    stress_owned[from].delete(keep);
    stress_owned[to].push_back(vrf);
    stress_moves++;
    stress_moving.delete(vrf);
  endtask

  task automatic stress_mover_thread();
    while (stress_threads_on) begin
      int unsigned from = $urandom_range(PARTS - 1);
      int unsigned to = (from + 1 + $urandom_range(PARTS - 2)) % PARTS;
      int unsigned vrf;
      repeat (10000 + $urandom_range(20000)) @(posedge clk);
      if (!stress_on || stress_owned[from].size() < 2) continue;
      vrf = stress_owned[from][$urandom_range(stress_owned[from].size() - 1)];
      if (!stress_moving.exists(vrf)) stress_move(vrf, from, to);
    end
  endtask

  // Trees of every stress VRF, with their leaf counts. The word owners of
  // earlier checks are dropped first, because words have moved between the
  // tables since.
  task automatic stress_trees(string when, bit occupancy, ref int unsigned leaves_most);
    int unsigned leaves = 0;
    int unsigned routes = 0;
    tree_view_clear();
    for (int p = 0; p < PARTS; p++) begin
      for (int i = 0; i < stress_owned[p].size(); i++) begin
        for (int f = 0; f < 2; f++) begin
          tree_shape_t shape;
          check_tree(stress_owned[p][i], 1'(f), shape);
          if (shape.valid) leaves += shape.nodes[LAST_STAGE].size();
          routes += model.get_table(stress_owned[p][i], 1'(f)).size();
        end
      end
    end
    if (leaves > leaves_most) leaves_most = leaves;
    $display("MEASURE host_stress %s: %0d routes in %0d leaves over %0d VRFs", when, routes, leaves,
             PARTS * STRESS_VRFS_PER_PART);
    if (occupancy) occupancy_report({"host_stress ", when});
  endtask

  task automatic test_host_stress();
    int unsigned     vrfs[$];
    int unsigned     leaves_most = 0;
    int unsigned     leaves_grown;
    int unsigned     leaves_end = 0;
    int unsigned     done_before[PARTS];
    longint unsigned progress[PARTS];
    stress_phase_e   phases[3] = '{STRESS_GROW, STRESS_MIXED, STRESS_SHRINK};
    string           kinds = "";

    start_test();
    host_long_latency(1'b1);
    reg_write(REG_IRQ_ENABLE, IRQ_RING_ERROR);
    stress_moving.delete();
    stress_kinds.delete();
    stress_errors_base = u_mem.beat_errors_given;
    stress_restarts = 0;
    stress_moves = 0;
    stress_refusals = 0;
    for (int p = 0; p < PARTS; p++) begin
      stress_owned[p].delete();
      for (int unsigned k = 0; k < STRESS_VRFS_PER_PART; k++) begin
        automatic int unsigned v = STRESS_FIRST_VRF + STRESS_VRFS_PER_PART * p + k;
        if (p != 0) map_vrf(v, p, 1'b1);
        stress_owned[p].push_back(v);
        vrfs.push_back(v);
      end
    end
    gen.traffic_vrfs = vrfs;
    traffic_on = 1'b1;
    stress_start = cyc;
    stress_threads_on = 1'b1;
    fork
      stress_errors_thread();
      stress_restarts_thread();
      stress_mover_thread();
    join_none

    foreach (phases[k]) begin
      stress_phase = phases[k];
      for (int p = 0; p < PARTS; p++) begin
        stress_made[p] = 0;
        done_before[p] = stored_count[p];
        progress[p] = cyc;
      end
      stress_on = 1'b1;
      for (int p = 0; p < PARTS; p++) begin
        automatic int unsigned q = p;
        fork
          stress_generator(q);
        join_none
      end

      // Watchdog of the phase: each partition completes something while it
      // has commands, and the phase ends in time
      forever begin
        bit made = 1'b1;
        repeat (1000) @(posedge clk);
        for (int p = 0; p < PARTS; p++) begin
          if (stored_count[p] != done_before[p] || submitted[p].size() == 0 ||
              !submitted[p][0].rung) begin
            done_before[p] = stored_count[p];
            progress[p] = cyc;
          end else if (cyc - progress[p] > STRESS_STALL) begin
            finish_fail($sformatf("partition %0d: no completion for %0d cycles with %0d commands outstanding, the first %s at %0d (fetched %0d, read whole %0d)",
                                  p, cyc - progress[p], submitted[p].size(),
                                  cmd_str(submitted[p][0].cmd), submitted[p][0].index,
                                  submitted[p][0].fetched, submitted[p][0].read_ok));
          end
          if (stress_made[p] < STRESS_PHASE_COMMANDS) made = 1'b0;
        end
        if (cyc - stress_start > STRESS_LIMIT) begin
          finish_fail($sformatf("host_stress ran past %0d cycles", STRESS_LIMIT));
        end
        if (made && stress_moving.num() == 0) break;
      end
      stress_on = 1'b0;
      repeat (100) @(posedge clk);
      u_mem.beat_err_armed = 1'b0;
      while (stress_error_open() || stress_moving.num() != 0) begin
        repeat (500) @(posedge clk);
        kick();
        if (cyc - stress_start > STRESS_LIMIT) begin
          finish_fail($sformatf("host_stress ran past %0d cycles", STRESS_LIMIT));
        end
      end
      repeat (1000) @(posedge clk);
      for (int p = 0; p < PARTS; p++) doorbell(p);
      wait_commands(STRESS_STALL);
      stress_trees($sformatf("after phase %0d", k), k < 2, leaves_most);
      if (k == 0) leaves_grown = leaves_most;
    end
    stress_threads_on = 1'b0;
    stress_trees("at the end", 1'b0, leaves_end);

    foreach (stress_kinds[kind]) kinds = {kinds, $sformatf(" %0d %s", stress_kinds[kind], kind)};
    $display("MEASURE host_stress: %0d cycles,%s; %0d read errors, %0d restarts, %0d VRFs moved, %0d map writes refused",
             cyc - stress_start, kinds, u_mem.beat_errors_given - stress_errors_base,
             stress_restarts, stress_moves,
             stress_refusals);
    status_report();
    if (stress_restarts == 0 || stress_restarts != u_mem.beat_errors_given - stress_errors_base) begin
      fail($sformatf("%0d read errors given and %0d restarts",
                     u_mem.beat_errors_given - stress_errors_base, stress_restarts));
    end else begin
      pass();
    end
    if (stress_moves == 0) fail("no VRF was moved to another partition");
    if (leaves_end >= leaves_grown || leaves_grown <= PARTS * STRESS_VRFS_PER_PART * 2) begin
      fail($sformatf("leaves grew to %0d and shrank to %0d: no merges shown", leaves_grown,
                     leaves_end));
    end else begin
      pass();
    end
    traffic_on = 1'b0;
    sweep(vrfs, 8);
    host_id_report();
  endtask

  // DISPATCH
  initial
    forever begin
      wait (test_go == CHECK_TEST_BASE + 1);
      test_scrub_grant_writeback();
      test_go = 0;
    end

  initial
    forever begin
      wait (test_go == CHECK_TEST_BASE + 2);
      test_host_stress();
      test_go = 0;
    end
