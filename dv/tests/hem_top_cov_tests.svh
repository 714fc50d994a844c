  // SIBLING READS AFTER A WRITE, DROPPED WRITE-BACKS AND TABLE REPAIRS
  localparam int unsigned COV_TEST_BASE = 6000;

  string cov_tests[$] = '{"ecc_sibling_partial", "scrub_dropped", "scrub_tables"};

  // Dispatch number of a test of this list, 0 when it is not one
  function automatic int unsigned cov_number(string name);
    foreach (cov_tests[i]) if (cov_tests[i] == name) return COV_TEST_BASE + i + 1;
    return 0;
  endfunction

  // DELETE STOPPED AFTER ITS WALK
  // A route R spans the separator between a leaf A and its right
  // neighbour, so its delete walks first and then takes the start entry out
  // of A in a pass of its own. A is not its parent's first child and is
  // held at the minimum, so the start pass reads A's left sibling for a
  // borrow or a merge. The sibling holds two flips in both replicas, so the
  // start pass stops after the walk has written: the delete completes as
  // partly applied and faults the VRF. Lookups that read the sibling answer
  // error on both lanes, and every other key answers as before or after the
  // delete. The tree keeps its entries, since the stop comes before the
  // start entry is removed.
  localparam int unsigned PARTIAL_VRF = 120;

  task automatic sibling_partial_case(logic family, bit merge, int unsigned vrf);
    int unsigned     minimum = min_entries(CFG, family);
    string           what = $sformatf("vrf %0d %s: delete after its walk, sibling for a %s bad in both replicas",
                                      vrf, family_name(family), merge ? "merge" : "borrow");
    two_leaf_e       want = merge ? TL_START_MERGE : TL_START_BORROW_LEFT;
    tree_shape_t     shape;
    tree_shape_t     prior;
    del_shape_t      d;
    locate_t         at;
    order_key_t      keep[$];
    leaf_goal_t      goals[$];
    tree_addr_t      start;
    int unsigned     len;
    tree_addr_t      filler_start;
    int unsigned     filler_len;
    hem_cmd_t        cmd;
    int              sibling = -1;
    int unsigned     faulted;
    int unsigned     hits_before;
    longint unsigned errors_before;
    longint unsigned lane_errors[LANES];
    logic    [31:0] count;
    bit              done;
    bit              ok = 1'b1;

    note($sformatf("=== %s", what));
    gen.traffic_vrfs = '{vrf};
    grow_to(family, vrf, LAST_PARENT, -1, 1'b0, shape);
    while (shape.root_stage == int'(LAST_PARENT) && shape.nodes[LAST_PARENT][0].count < 3) begin
      grow_step(family, vrf, shape);
    end

    // Route over a separator, then the leaf counts for the repair
    span_insert(family, vrf, LAST_PARENT, merge ? SIDE_NOT_FIRST_CHILD : SIDE_NOT_FIRST_ROOM, shape,
                done, start, len);
    if (!done) begin
      fail($sformatf("%s: no separator fits the case", what));
      return;
    end
    delete_shape(vrf, family, start, len, d);
    keep = '{d.start_key, d.end_key};
    if (!merge) goals.push_back('{first_key_of(family, sibling_ptr(d.at_start, 1'b0)), minimum + 2});
    goals.push_back('{d.end_key, minimum + 1});
    goals.push_back('{d.start_key, minimum});
    foreach (goals[i]) begin
      if (ok) set_leaf(vrf, family, goals[i].key, goals[i].count, keep, shape, ok);
    end

    // Sibling written once more with the flips in both replicas
    locate(vrf, family, d.start_key, at);
    if (ok) sibling = sibling_ptr(at, 1'b0);
    if (sibling >= 0) begin
      locate_t at_sibling;
      locate(vrf, family, first_key_of(family, sibling), at_sibling);
      ok = pair_filler(vrf, family, at_sibling, 0, int'(at_sibling.leaf_node.count), 1'b0,
                       filler_start, filler_len);
      if (ok) begin
        strict_command(route_cmd(OP_INSERT, family, vrf, filler_start, filler_len, 20'h7B001),
                       shape);
        ok = last_ok();
      end
      if (ok) begin
        maint_quiet();
        hits_before = inject_hits;
        inject_arm(TARGET_NODE, BOTH_LANES, LAST_STAGE, int'(family), 1'b1, 0, 2);
        strict_command(route_cmd(OP_DELETE, family, vrf, filler_start, filler_len, 20'h0), shape);
        inject.armed = 1'b0;
        ok = last_ok() && inject_hits != hits_before;
      end
    end

    // The shape the case needs
    delete_shape(vrf, family, start, len, d);
    if (!ok || two_leaf_case(family, d) != want ||
        sibling_ptr(d.at_start, 1'b0) != int'(inject_hit_address)) begin
      fail($sformatf("%s: set-up gave %s, %s, flips in word %0d", what,
                     two_leaf_name(two_leaf_case(family, d)), shape_text(family, d),
                     inject_hit_address));
      return;
    end
    note($sformatf("%s: %s, sibling %0d of %0d entries holds the flips", what,
                   shape_text(family, d), sibling, leaf_count_of(family, sibling)));
    damaged.push_back('{vrf: vrf, family: family, has_cmd: 1'b0, cmd: '0, ptr: sibling});

    // The delete under test, taken as partly applied from the start so
    // that lookups may give either answer once it has ended
    cmd = route_cmd(OP_DELETE, family, vrf, start, len, 20'h0);
    damaged[$].has_cmd = 1'b1;
    damaged[$].cmd = cmd;
    hot_ranges.delete();
    hot_ranges.push_back('{vrf: vrf, family: family, prefix: tree_to_addr(family, start), len: len});
    hot_leaf(vrf, family, leaf_node(family, sibling));
    check_tree(vrf, family, prior);
    fault_count(faulted);
    ecc_clear();
    errors_before = lookup_errors();
    foreach (lane_errors[l]) lane_errors[l] = error_responses[l];
    maint_command(cmd, ST_PARTIAL, vrf);

    for (int l = 0; l < LANES; l++) begin
      if (error_responses[l] == lane_errors[l]) fail($sformatf("%s: no lookup on lane %0d met the sibling", what, l));
      else pass();
    end
    check_tree(vrf, family, shape);
    if (shape.entries != prior.entries ||
        shape.nodes[LAST_STAGE].size() != prior.nodes[LAST_STAGE].size()) begin
      fail($sformatf("%s: %0d entries in %0d leaves after the stop, %0d in %0d before", what,
                     shape.entries, shape.nodes[LAST_STAGE].size(), prior.entries,
                     prior.nodes[LAST_STAGE].size()));
    end else begin
      pass();
    end
    maint_fault_checks(vrf, faulted, lookup_errors() - errors_before, class_of(family, LAST_STAGE),
                       sibling, what);

    // The sibling read returns both copies, each counted once
    reg_read(REG_ECC_UNCORRECTABLE, count);
    if (longint'(count) != longint'(lookup_errors() - errors_before) + 2) begin
      fail($sformatf("%s: ECC_UNCORRECTABLE %0d with %0d lookups answered error, expected 2 more",
                     what, count, lookup_errors() - errors_before));
    end else begin
      pass();
    end

    // A faulted VRF refuses every later command, in both families
    for (int f = 0; f < 2; f++) begin
      route_t other = first_route(vrf, 1'(f));
      submit_refused(CASE_PART, OP_INSERT, 1'(f), vrf, other.prefix, other.len);
    end
    wait_stored(CASE_PART);
    quiet_sweep('{vrf}, 8);
  endtask

  task automatic test_ecc_sibling_partial();
    int unsigned vrf = PARTIAL_VRF;
    maint_start();
    damaged.delete();
    for (int f = 0; f < 2; f++) begin
      for (int merge = 0; merge < 2; merge++) begin
        sibling_partial_case(1'(f), 1'(merge), vrf);
        vrf++;
      end
    end
    maint_quiet();
    damaged.delete();
    if (special_status.num() != 0) begin
      fail($sformatf("%0d predicted completions never seen", special_status.num()));
    end
  endtask

  // WRITE-BACK DROPPED
  // Each target is the IPv4 root leaf of a VRF of its own, given one flip
  // in lane 0's copy just before the scrubber gets to it, and the command
  // under test inserts a route into it. SCRUB_PERIOD is 0, so the scrubber
  // reads only in slots that the engine leaves idle. The doorbell is rung
  // when the scrubber reads the word K places ahead of the target, where K
  // is the number of idle slots measured between the doorbell and the
  // engine's write on a clean leaf. The scrubber then reads the target in
  // the last idle slot before the engine writes it, and its write-back
  // waits behind the next read, so the engine's write comes first and the
  // write-back must be dropped. Targets are tried at K and one place either
  // side.
  localparam int unsigned DROP_VRF = 8;
  localparam int unsigned DROP_VRFS = 240;
  localparam int unsigned DROP_LEAD = 40;  // words ahead of the calibration target
  localparam int unsigned DROP_GAP = 40;  // words the scrubber passes while a flip is planted
  localparam int          DROP_OFFSETS[5] = '{0, -1, 1, 0, 2};

  `define HEM_DROP_RAM dut.g_lane[0].u_lane.g_stage[LAST_STAGE].g_used.u_stage.g_family[0].g_mem.u_mem.u_ram

  bit          drop_watch = 1'b0;
  bit          drop_armed = 1'b0;
  bit          drop_fired = 1'b0;
  bit          drop_written = 1'b0;
  int unsigned drop_target;
  int unsigned drop_trigger;
  int unsigned drop_reads;  // reads of other words between the doorbell and the write
  int          drop_last_read = -1;

  // Lookups are off, so every read of another word is the scrubber's
  always @(negedge clk) begin
    if (drop_watch && rst_n && `HEM_DROP_RAM.en_i) begin
      automatic int unsigned address = int'(`HEM_DROP_RAM.addr_i);
      if (`HEM_DROP_RAM.write_i) begin
        if (drop_fired && !drop_written && address == drop_target) drop_written = 1'b1;
      end else if (address != drop_target) begin
        drop_last_read = int'(address);
        if (drop_fired && !drop_written) drop_reads++;
        if (drop_armed && address == drop_trigger) begin
          drop_armed = 1'b0;
          drop_fired = 1'b1;
          drop_reads = 0;
        end
      end
    end
  end

  `undef HEM_DROP_RAM

  function automatic hem_cmd_t drop_cmd(int unsigned vrf);
    return gen.make_cmd(OP_INSERT, FAM_V4, vrf, ip4(10, vrf % 256, 9, 0), 24, 20'(20'h2D000 + vrf));
  endfunction

  // Rings the command on the read of the trigger word and returns the reads
  // counted up to the engine's write of the target.
  task automatic drop_attempt(int unsigned vrf, int unsigned target, int unsigned trigger,
                              output int unsigned reads, output bit missed);
    longint unsigned start = cyc;
    missed = 1'b0;
    reads = 0;
    submit(CASE_PART, drop_cmd(vrf), 1'b0);
    while (sw_queue[CASE_PART].size() != 0) @(posedge clk);
    if (drop_last_read >= int'(trigger)) begin
      missed = 1'b1;
      ring_doorbell(CASE_PART);
      wait_stored(CASE_PART);
      return;
    end
    drop_target = target;
    drop_trigger = trigger;
    drop_fired = 1'b0;
    drop_written = 1'b0;
    drop_armed = 1'b1;
    while (!drop_fired) begin
      @(posedge clk);
      kick();
      if (cyc - start > scrub_pass_cycles()) begin
        fail($sformatf("scrubber never read word %0d", trigger));
        drop_armed = 1'b0;
        ring_doorbell(CASE_PART);
        wait_stored(CASE_PART);
        missed = 1'b1;
        return;
      end
    end
    ring_doorbell(CASE_PART);
    wait_stored(CASE_PART);
    if (!drop_written) fail($sformatf("vrf %0d: no engine write of word %0d seen", vrf, target));
    reads = drop_reads;
  endtask

  // One flip in lane 0's copy of a root leaf, written by a second route
  task automatic drop_plant(int unsigned vrf, int unsigned target, output bit planted);
    int unsigned hits_before = inject_hits;
    inject_arm(TARGET_NODE, 0, LAST_STAGE, int'(FAM_V4), 1'b0, target, 1);
    insert_route(CASE_PART, second_route(vrf, FAM_V4));
    wait_stored(CASE_PART);
    inject.armed = 1'b0;
    planted = inject_hits != hits_before && int'(root_of(0, vrf, FAM_V4).ptr) == target;
    if (!planted) fail($sformatf("vrf %0d: no flip planted in its root leaf %0d", vrf, target));
  endtask

  task automatic test_scrub_dropped();
    int unsigned   vrf_at[int];  // VRF by root leaf
    int unsigned   leaves[$];
    int unsigned   vrfs[$];
    int unsigned   calibration = 0;
    int unsigned   lead;
    int unsigned   reads;
    int unsigned   tried = 0;
    int unsigned   next = 0;
    bit            found = 1'b0;
    bit            missed;
    bit            planted;
    scrub_counts_t first_counts;
    scrub_counts_t step_start;
    scrub_counts_t after;
    logic   [31:0] corrected;
    logic   [31:0] uncorrectable;
    tree_shape_t   shape;

    start_test();
    ecc_setup();
    reg_write(REG_SCRUB_PERIOD, 0);
    u_axil.delay_pct = 0;

    // One root leaf per VRF
    for (int unsigned v = DROP_VRF; v < DROP_VRF + DROP_VRFS; v++) begin
      insert_route(CASE_PART, first_route(v, FAM_V4));
    end
    wait_commands();
    for (int unsigned v = DROP_VRF; v < DROP_VRF + DROP_VRFS; v++) begin
      hem_root_t root = root_of(0, v, FAM_V4);
      if (!root.valid || root.stage != LAST_STAGE) begin
        fail($sformatf("vrf %0d: root entry 0x%h after one insert", v, root));
        return;
      end
      vrf_at[int'(root.ptr)] = v;
      leaves.push_back(root.ptr);
    end
    leaves.sort();
    note($sformatf("root leaves from word %0d to %0d", leaves[0], leaves[$]));

    // Idle slots between the doorbell and the engine's write, on a clean leaf
    foreach (leaves[i]) begin
      if (!found && leaves[i] >= DROP_LEAD) begin
        calibration = leaves[i];
        next = i + 1;
        found = 1'b1;
      end
    end
    if (!found) begin
      fail($sformatf("no root leaf at word %0d or above", DROP_LEAD));
      return;
    end
    scrub_counts(first_counts);
    drop_watch = 1'b1;
    reg_write(REG_SCRUB_CTRL, SCRUB_ENABLE);
    drop_attempt(vrf_at[calibration], calibration, calibration - DROP_LEAD, reads, missed);
    if (missed || reads == 0 || reads >= DROP_LEAD) begin
      fail($sformatf("calibration on word %0d: %0d idle slots before the write", calibration, reads));
      drop_watch = 1'b0;
      return;
    end
    lead = reads;
    note($sformatf("%0d idle slots between the doorbell and the engine's write", lead));

    // Each target far enough ahead of the scrubber for its flip and trigger
    while (tried < $size(DROP_OFFSETS) && next < leaves.size()) begin
      int unsigned target = leaves[next++];
      int unsigned trigger;
      if (drop_last_read < 0 || target < lead + DROP_GAP + 2 ||
          target - lead - DROP_GAP - 2 < int'(drop_last_read)) begin
        continue;
      end
      drop_target = target;
      drop_plant(vrf_at[target], target, planted);
      if (!planted) break;
      trigger = target - (lead + DROP_OFFSETS[tried]);
      scrub_counts(step_start);
      drop_attempt(vrf_at[target], target, trigger, reads, missed);
      scrub_counts(after);
      note($sformatf("word %0d rung %0d words ahead: %0d reads, corrected +%0d dropped +%0d%s",
                     target, lead + DROP_OFFSETS[tried], reads,
                     after.corrected - step_start.corrected, after.dropped - step_start.dropped,
                     missed ? ", trigger already passed" : ""));
      vrfs.push_back(vrf_at[target]);
      tried++;
    end
    drop_watch = 1'b0;
    repeat (20 * FRAME) @(posedge clk);
    scrub_counts(after);

    // At least one write-back dropped, each after a read of a flipped copy
    if (after.dropped == first_counts.dropped) begin
      fail($sformatf("no write-back dropped in %0d attempts", tried));
    end else begin
      pass();
    end
    if (after.dropped - first_counts.dropped > after.corrected - first_counts.corrected ||
        after.corrected - first_counts.corrected > tried ||
        after.uncorrectable != first_counts.uncorrectable || after.lost != first_counts.lost) begin
      fail($sformatf(
           "scrub counts: corrected +%0d uncorrectable +%0d lost +%0d dropped +%0d over %0d targets",
           after.corrected - first_counts.corrected,
           after.uncorrectable - first_counts.uncorrectable,
           after.lost - first_counts.lost,
           after.dropped - first_counts.dropped,
           tried
           ));
    end else begin
      pass();
    end

    // The engine's writes stand and read clean in both copies
    ecc_clear();
    quiet_sweep(vrfs, 8);
    reg_read(REG_ECC_CORRECTED, corrected);
    reg_read(REG_ECC_UNCORRECTABLE, uncorrectable);
    if (corrected != 0 || uncorrectable != 0) begin
      fail($sformatf("target leaves after the scrub: ECC_CORRECTED %0d ECC_UNCORRECTABLE %0d",
                     corrected, uncorrectable));
    end else begin
      pass();
    end
    foreach (vrfs[i]) check_tree(vrfs[i], FAM_V4, shape);
    u_axil.delay_pct = 30;
  endtask

  // DISPATCH
  initial
    forever begin
      wait (test_go == COV_TEST_BASE + 1);
      test_ecc_sibling_partial();
      test_go = 0;
    end

  initial
    forever begin
      wait (test_go == COV_TEST_BASE + 2);
      test_scrub_dropped();
      test_go = 0;
    end

  initial
    forever begin
      wait (test_go == COV_TEST_BASE + 3);
      test_scrub_tables();
      test_go = 0;
    end
