  // SIBLING READS AFTER A WRITE, DROPPED WRITE-BACKS AND TABLE REPAIRS
  localparam int unsigned COV_TEST_BASE = 6000;

  string cov_tests[$] = '{"ecc_sibling_partial", "scrub_dropped", "scrub_tables", "scrub_grant",
                           "random_accounts", "cpl_restart", "cpl_reenable", "fetch_page",
                           "ecc_split_copies", "insert_held_partial"};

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

  // ANSWERS AROUND THE PARTLY APPLIED DELETE
  // Lookups of the VRF and family that do not read the sibling are judged
  // as they leave, against the delete's first write (in any memory of
  // either lane) and its completion. A lookup that left by the first write
  // must give the table before the delete. One accepted after the
  // completion was written must give the table after it, because the walk
  // has given the range its covering value and the start pass stopped
  // before it removed anything. One in between may give either, each
  // answer taken whole from one of the two tables.
  typedef enum int unsigned {
    SEEN_BEFORE,
    SEEN_EITHER,
    SEEN_AFTER
  } partial_class_e;

  typedef struct {
    int unsigned     vrf;
    logic            family;
    int unsigned     sibling;
    hem_cmd_t        cmd;
    bit              written;
    longint unsigned first_write;
    int unsigned     lookups[3];  // by class
    int unsigned     differ[3];  // of those, keys whose two answers differ
  } partial_case_t;

  partial_case_t partial_cases[$];
  bit            partial_watch = 1'b0;  // the last case's delete may write

  `define HEM_PARTIAL_NODE_RAM(l, s, f) dut.g_lane[l].u_lane.g_stage[s].g_used.u_stage.g_family[f].g_mem.u_mem.u_ram
  `define HEM_PARTIAL_ROOT_RAM(l) dut.g_lane[l].u_lane.u_ingress.u_root_table
  `define HEM_PARTIAL_DEFAULT_RAM(l) dut.g_lane[l].u_lane.u_result.u_default_table

  function automatic void partial_write();
    if (!partial_watch || partial_cases.size() == 0 || partial_cases[$].written) return;
    partial_cases[$].written = 1'b1;
    partial_cases[$].first_write = cyc;
  endfunction

  for (genvar l = 0; l < LANES; l++) begin : g_partial_write
    always @(posedge clk) begin
      if (rst_n && `HEM_PARTIAL_ROOT_RAM(l).en_i && `HEM_PARTIAL_ROOT_RAM(l).write_i) partial_write();
      if (rst_n && `HEM_PARTIAL_DEFAULT_RAM(l).en_i && `HEM_PARTIAL_DEFAULT_RAM(l).write_i) begin
        partial_write();
      end
    end

    for (genvar s = 0; s < CFG.stages; s++) begin : g_stage
      for (genvar f = 0; f < 2; f++) begin : g_family
        if (has_memory(CFG, 1'(f), s)) begin : g_mem
          always @(posedge clk) begin
            if (rst_n && `HEM_PARTIAL_NODE_RAM(l, s, f).en_i && `HEM_PARTIAL_NODE_RAM(l, s, f).write_i) begin
              partial_write();
            end
          end
        end
      end
    end
  end

  `undef HEM_PARTIAL_NODE_RAM
  `undef HEM_PARTIAL_ROOT_RAM
  `undef HEM_PARTIAL_DEFAULT_RAM

  // Decided in the cycle of the response, before the falling edge checks it
  always @(posedge clk) begin
    if (rst_n && partial_cases.size() != 0) begin
      for (int l = 0; l < LANES; l++) begin
        for (int i = 0; i < expected[l].size(); i++) begin
          automatic hem_ref_lookup lookup = expected[l][i];
          if (lookup.accept_cycle + LATENCY != cyc) continue;
          foreach (partial_cases[c]) begin
            automatic hem_cmd_t       pending[$];
            automatic answer_t        both[$];
            automatic partial_class_e seen;
            automatic longint unsigned done;
            if (lookup.req.vrf != partial_cases[c].vrf || lookup.req.family != partial_cases[c].family) begin
              continue;
            end
            if (path_reads(lookup.req, LAST_STAGE, partial_cases[c].sibling)) continue;
            pending.push_back(partial_cases[c].cmd);
            model.answer_set(int'(lookup.req.vrf), lookup.req.family, lookup.req.key, pending, both);
            done = special_done.exists(partial_cases[c].cmd.cookie) ?
                special_done[partial_cases[c].cmd.cookie] : '1;
            if (done != '1 && lookup.accept_cycle > done) seen = SEEN_AFTER;
            else if (!partial_cases[c].written || partial_cases[c].first_write >= cyc) seen = SEEN_BEFORE;
            else seen = SEEN_EITHER;
            lookup.answers.delete();
            if (seen != SEEN_AFTER) lookup.answers.push_back(both[0]);
            if (seen != SEEN_BEFORE && (seen == SEEN_AFTER || both.size() > 1)) begin
              lookup.answers.push_back(both[both.size()-1]);
            end
            partial_cases[c].lookups[seen]++;
            if (both.size() > 1) partial_cases[c].differ[seen]++;
          end
        end
      end
    end
  end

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
    longint unsigned doorbell_at = 0;
    longint unsigned done_at = 0;
    logic    [31:0] count;
    bit              done;
    bit              ok = 1'b1;

    note($sformatf("=== %s", what));
    gen.traffic_vrfs = '{vrf};
    grow_to(family, vrf, LAST_PARENT - 1, -1, 1'b0, shape);

    // Route over a separator one stage above the leaves' parents, so that
    // the start leaf is a last child and is repaired by its left sibling,
    // which the walk does not read. Then the leaf counts for the repair.
    span_insert(family, vrf, LAST_PARENT - 1, merge ? SIDE_NOT_FIRST_CHILD : SIDE_NOT_FIRST_ROOM,
                shape, done, start, len);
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

    // The delete under test, with every other lookup judged by when it ran
    cmd = route_cmd(OP_DELETE, family, vrf, start, len, 20'h0);
    partial_cases.push_back('{vrf: vrf, family: family, sibling: sibling, cmd: cmd, default: '0});
    hot_ranges.delete();
    hot_ranges.push_back('{vrf: vrf, family: family, prefix: tree_to_addr(family, start), len: len});
    hot_leaf(vrf, family, leaf_node(family, sibling));
    check_tree(vrf, family, prior);
    fault_count(faulted);
    ecc_clear();
    errors_before = lookup_errors();
    foreach (lane_errors[l]) lane_errors[l] = error_responses[l];
    partial_watch = 1'b1;
    maint_command(cmd, ST_PARTIAL, vrf);
    if (special_done.exists(cmd.cookie)) begin
      done_at = special_done[cmd.cookie];
      doorbell_at = done_at - cpl_latency[CASE_PART][$];
    end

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
    partial_watch = 1'b0;

    // Lookups fell in every class, with keys whose answer the delete changes
    $display("MEASURE %s: lookups before the first write %0d (%0d changed by the delete), in between %0d (%0d), after the completion %0d (%0d); first write %0d and completion %0d cycles after the doorbell",
             what, partial_cases[$].lookups[SEEN_BEFORE], partial_cases[$].differ[SEEN_BEFORE],
             partial_cases[$].lookups[SEEN_EITHER], partial_cases[$].differ[SEEN_EITHER],
             partial_cases[$].lookups[SEEN_AFTER], partial_cases[$].differ[SEEN_AFTER],
             partial_cases[$].first_write - doorbell_at, done_at - doorbell_at);
    if (!partial_cases[$].written || partial_cases[$].differ[SEEN_BEFORE] == 0 ||
        partial_cases[$].differ[SEEN_AFTER] == 0) begin
      fail($sformatf("%s: no write seen, or no changed key looked up before the write or after the completion",
                     what));
    end else begin
      pass();
    end
  endtask

  task automatic test_ecc_sibling_partial();
    int unsigned vrf = PARTIAL_VRF;
    maint_start();
    damaged.delete();
    partial_cases.delete();
    for (int f = 0; f < 2; f++) begin
      for (int merge = 0; merge < 2; merge++) begin
        sibling_partial_case(1'(f), 1'(merge), vrf);
        vrf++;
      end
    end
    maint_quiet();
    damaged.delete();
    partial_cases.delete();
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
  //
  // Every read that finds the flip owes one write-back, which is either
  // seen at both replicas' write ports with the old contents or dropped,
  // so SCRUB_DROPPED must step by the corrections less the write-backs
  // seen. The engine's write of each target carries flips of its own
  // (one or two in lane 1's copy, or two in both), so the word needs the
  // scrubber again, and the next pass must find it and repair it.
  localparam int unsigned DROP_VRF = 8;
  localparam int unsigned DROP_VRFS = 240;
  localparam int unsigned DROP_LEAD = 40;  // words ahead of the calibration target
  localparam int unsigned DROP_GAP = 40;  // words the scrubber passes while a flip is planted
  localparam int          DROP_OFFSETS[5] = '{0, -1, 1, 0, 2};
  localparam int unsigned DROP_LANES[5] = '{1, 1, 1, BOTH_LANES, 1};  // flips of the engine's write
  localparam int unsigned DROP_FLIPS[5] = '{1, 2, 1, 2, 2};

  `define HEM_DROP_RAM dut.g_lane[0].u_lane.g_stage[LAST_STAGE].g_used.u_stage.g_family[0].g_mem.u_mem.u_ram
  `define HEM_FOLLOW_RAM(l) dut.g_lane[l].u_lane.g_stage[LAST_STAGE].g_used.u_stage.g_family[0].g_mem.u_mem.u_ram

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

  // FOLLOWED WORDS
  // Writes of each target at both replicas, sorted by their contents: the
  // old word (a write-back of the planted flip), the engine's first write,
  // the engine's word again (a repair of the engine's flips) or anything
  // else. Writes are sampled at the rising edge, where the flips forced
  // since the falling edge are on the write data.
  typedef struct {
    int unsigned         vrf;
    int unsigned         lane;  // flips of the engine's write, BOTH_LANES for both
    int unsigned         flips;
    bit                  planting;
    bit                  have_old;
    logic [INJECT_W-1:0] old_word;  // lane 1's clean copy after the plant
    bit                  engine_written;
    longint unsigned     engine_cycle;
    logic [INJECT_W-1:0] engine_word;  // lane 0's copy of the engine's write
    int unsigned         old_before[LANES];  // old word written back before the engine's write
    int unsigned         old_after[LANES];  // and after it
    int unsigned         repairs[LANES];  // engine's word written again
    int unsigned         others[LANES];
  } follow_t;

  follow_t follow[int];  // by word

  always @(posedge clk) begin
    if (rst_n && follow.num() != 0) begin
      for (int l = 0; l < LANES; l++) begin
        automatic logic                en = (l == 0) ? `HEM_FOLLOW_RAM(0).en_i : `HEM_FOLLOW_RAM(1).en_i;
        automatic logic                write = (l == 0) ? `HEM_FOLLOW_RAM(0).write_i :
            `HEM_FOLLOW_RAM(1).write_i;
        automatic int                  address = (l == 0) ? int'(`HEM_FOLLOW_RAM(0).addr_i) :
            int'(`HEM_FOLLOW_RAM(1).addr_i);
        automatic logic [INJECT_W-1:0] data = (l == 0) ? INJECT_W'(`HEM_FOLLOW_RAM(0).wdata_i) :
            INJECT_W'(`HEM_FOLLOW_RAM(1).wdata_i);
        if (!en || !write || !follow.exists(address)) continue;
        if (follow[address].planting) begin
          if (l == 1) begin
            follow[address].old_word = data;
            follow[address].have_old = 1'b1;
          end
        end else if (follow[address].have_old && data == follow[address].old_word) begin
          if (follow[address].engine_written) follow[address].old_after[l]++;
          else follow[address].old_before[l]++;
        end else if (!follow[address].engine_written) begin
          if (l == 0) begin
            follow[address].engine_written = 1'b1;
            follow[address].engine_cycle = cyc;
            follow[address].engine_word = data;
          end else begin
            follow[address].others[l]++;
          end
        end else if (cyc == follow[address].engine_cycle) begin
          if (l == 0) follow[address].others[l]++;
        end else if (data == follow[address].engine_word) begin
          follow[address].repairs[l]++;
        end else begin
          follow[address].others[l]++;
        end
      end
    end
  end

  `undef HEM_DROP_RAM
  `undef HEM_FOLLOW_RAM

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
    settle_waves();
    if (!drop_written) fail($sformatf("vrf %0d: no engine write of word %0d seen", vrf, target));
    reads = drop_reads;
  endtask

  // One flip in lane 0's copy of a root leaf, written by a second route
  task automatic drop_plant(int unsigned vrf, int unsigned target, output bit planted);
    int unsigned hits_before = inject_hits;
    inject_arm(TARGET_NODE, 0, LAST_STAGE, int'(FAM_V4), 1'b0, target, 1);
    insert_route(CASE_PART, second_route(vrf, FAM_V4));
    wait_stored(CASE_PART);
    settle_waves();
    inject.armed = 1'b0;
    planted = inject_hits != hits_before && int'(root_of(0, vrf, FAM_V4).ptr) == target;
    if (!planted) fail($sformatf("vrf %0d: no flip planted in its root leaf %0d", vrf, target));
  endtask

  function automatic int unsigned follow_sum(string what, bit lane1 = 1'b1);
    int unsigned total = 0;
    foreach (follow[w]) begin
      case (what)
        "old_before": total += follow[w].old_before[lane1];
        "old_after": total += follow[w].old_after[lane1];
        "repairs": total += follow[w].repairs[lane1];
        default: total += follow[w].others[lane1];
      endcase
    end
    return total;
  endfunction

  function automatic string follow_text(int unsigned word);
    follow_t f = follow[word];
    return $sformatf(
        "word %0d (vrf %0d): engine write at %0d, old word written back %0d/%0d before and %0d/%0d after it, engine word again %0d/%0d, other writes %0d/%0d",
        word, f.vrf, f.engine_cycle, f.old_before[0], f.old_before[1], f.old_after[0],
        f.old_after[1], f.repairs[0], f.repairs[1], f.others[0], f.others[1]);
  endfunction

  task automatic test_scrub_dropped();
    int unsigned   vrf_at[int];  // VRF by root leaf
    int unsigned   leaves[$];
    int unsigned   vrfs[$];
    int unsigned   calibration = 0;
    int unsigned   lead;
    int unsigned   reads;
    int unsigned   tried = 0;
    int unsigned   next = 0;
    int            lost_word = -1;
    bit            found = 1'b0;
    bit            missed;
    bit            planted;
    scrub_counts_t first_counts;
    scrub_counts_t step_start;
    scrub_counts_t after;
    scrub_counts_t pass_start;
    scrub_counts_t pass_step = '0;
    logic   [31:0] corrected;
    logic   [31:0] uncorrectable;
    logic   [31:0] data;
    logic   [31:0] passes_before;
    int unsigned   owed;
    int unsigned   served;
    int unsigned   expected_drops;
    int unsigned   dropped_words[$];
    tree_shape_t   shape;

    start_test();
    ecc_setup();
    reg_write(REG_SCRUB_PERIOD, 0);
    u_axil.delay_pct = 0;
    follow.delete();
    inject_skip = 1'b0;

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
      follow[target] = '{vrf: vrf_at[target], lane: DROP_LANES[tried], flips: DROP_FLIPS[tried],
                         planting: 1'b1, default: '0};
      drop_plant(vrf_at[target], target, planted);
      follow[target].planting = 1'b0;
      if (!planted || !follow[target].have_old) break;

      // The engine's write takes its own flips, and the old word written
      // back is left as it is
      inject_arm(TARGET_NODE, DROP_LANES[tried], LAST_STAGE, int'(FAM_V4), 1'b0, target,
                 DROP_FLIPS[tried]);
      inject_skip = 1'b1;
      inject_skip_word = follow[target].old_word;
      trigger = target - (lead + DROP_OFFSETS[tried]);
      scrub_counts(step_start);
      drop_attempt(vrf_at[target], target, trigger, reads, missed);
      inject.armed = 1'b0;
      inject_skip = 1'b0;
      scrub_counts(after);
      note($sformatf("word %0d rung %0d words ahead: %0d reads, corrected +%0d dropped +%0d%s",
                     target, lead + DROP_OFFSETS[tried], reads,
                     after.corrected - step_start.corrected, after.dropped - step_start.dropped,
                     missed ? ", trigger already passed" : ""));
      if (DROP_LANES[tried] == BOTH_LANES) lost_word = int'(target);
      vrfs.push_back(vrf_at[target]);
      tried++;
    end
    drop_watch = 1'b0;
    repeat (20 * FRAME) @(posedge clk);
    scrub_counts(after);
    reg_read(REG_SCRUB_PASSES, passes_before);
    foreach (follow[w]) note(follow_text(w));

    // At least one write-back dropped
    if (after.dropped == first_counts.dropped) begin
      fail($sformatf("no write-back dropped in %0d attempts", tried));
    end else begin
      pass();
    end

    // Each read that finds one bad copy owes a write-back, seen or dropped.
    // A target the scrubber read after the engine's write in this pass is
    // repaired now (or lost), and every other one was read before that
    // write, so its write-back was either seen or dropped.
    owed = (after.corrected - first_counts.corrected) +
        (after.uncorrectable - first_counts.uncorrectable) - 2 * (after.lost - first_counts.lost);
    served = follow_sum("old_before") + follow_sum("repairs");
    expected_drops = 0;
    foreach (follow[w]) begin
      bit read_after = (follow[w].lane == BOTH_LANES) ? after.lost != first_counts.lost :
          follow[w].repairs[1] != 0;
      if (follow[w].old_before[1] == 0 && !read_after) begin
        expected_drops++;
        dropped_words.push_back(w);
      end
    end
    $display("MEASURE scrub_dropped: %0d targets, %0d write-backs owed, %0d seen, %0d targets without one, SCRUB_DROPPED +%0d",
             tried, owed, served, expected_drops, after.dropped - first_counts.dropped);
    if (after.dropped - first_counts.dropped != owed - served || served > owed ||
        after.dropped - first_counts.dropped != expected_drops) begin
      fail($sformatf(
           "scrub counts: corrected +%0d uncorrectable +%0d lost +%0d dropped +%0d, with %0d write-backs seen and %0d targets left without one",
           after.corrected - first_counts.corrected,
           after.uncorrectable - first_counts.uncorrectable,
           after.lost - first_counts.lost,
           after.dropped - first_counts.dropped,
           served,
           expected_drops
           ));
    end else begin
      pass();
    end
    foreach (follow[w]) begin
      if (!follow[w].engine_written || follow[w].old_after[0] != 0 || follow[w].old_after[1] != 0 ||
          follow[w].old_before[0] != follow[w].old_before[1] ||
          follow[w].repairs[0] != follow[w].repairs[1] || follow[w].others[0] != 0 ||
          follow[w].others[1] != 0) begin
        fail($sformatf("writes of a target: %s", follow_text(w)));
      end else begin
        pass();
      end
    end

    // The next pass reads every target again and repairs the engine's
    // flips. A word lost in both copies is found again in every pass.
    foreach (follow[w]) begin
      if (follow[w].lane == BOTH_LANES) begin
        pass_step.uncorrectable += 2;
        pass_step.lost += 1;
      end else if (follow[w].repairs[1] != 0) begin
        continue;
      end else if (follow[w].flips == 1) begin
        pass_step.corrected += 1;
      end else begin
        pass_step.uncorrectable += 1;
      end
    end
    scrub_counts(pass_start);
    scrub_wait_step(pass_start, pass_step, after);
    repeat (20 * FRAME) @(posedge clk);
    scrub_counts(after);
    reg_read(REG_SCRUB_PASSES, data);
    foreach (follow[w]) note(follow_text(w));
    $display("MEASURE scrub_dropped: next pass corrected +%0d uncorrectable +%0d lost +%0d, expected +%0d +%0d +%0d; %0d dropped words followed",
             after.corrected - pass_start.corrected, after.uncorrectable - pass_start.uncorrectable,
             after.lost - pass_start.lost, pass_step.corrected, pass_step.uncorrectable,
             pass_step.lost, dropped_words.size());
    if (after != pass_start + pass_step || data != passes_before + 1) begin
      fail($sformatf(
           "next pass: corrected +%0d uncorrectable +%0d lost +%0d dropped +%0d over %0d passes, expected +%0d +%0d +%0d +0 in one",
           after.corrected - pass_start.corrected,
           after.uncorrectable - pass_start.uncorrectable,
           after.lost - pass_start.lost,
           after.dropped - pass_start.dropped,
           data - passes_before,
           pass_step.corrected,
           pass_step.uncorrectable,
           pass_step.lost
           ));
    end else begin
      pass();
    end
    foreach (follow[w]) begin
      int unsigned want = (follow[w].lane == BOTH_LANES) ? 0 : 1;
      if (follow[w].repairs[0] != want || follow[w].repairs[1] != want || follow[w].others[0] != 0 ||
          follow[w].others[1] != 0 || follow[w].old_after[0] != 0 || follow[w].old_after[1] != 0) begin
        fail($sformatf("%0d repair expected by the next pass: %s", want, follow_text(w)));
      end else begin
        pass();
      end
    end
    if (lost_word >= 0) begin
      logic [31:0] log_want = {1'b1, 1'b0, 4'd0, 2'd0, 1'(FAM_V4), 3'(LAST_STAGE), 3'd0,
                               17'(lost_word)};
      // The word is found again in the next pass, which may set MORE
      reg_read(REG_SCRUB_LOG, data);
      data[30] = 1'b0;
      if (data != log_want) fail($sformatf("SCRUB_LOG 0x%08h, expected 0x%08h", data, log_want));
      else pass();
      reg_read(REG_IRQ_STATUS, data);
      if (!data[5]) fail($sformatf("IRQ_STATUS 0x%08h without SCRUB", data));
      else pass();
    end
    follow.delete();

    // The repaired leaves read clean in both copies, and the lost one
    // answers error on both lanes
    ecc_clear();
    begin
      int unsigned repaired[$];
      foreach (vrfs[i]) if (lost_word < 0 || vrfs[i] != vrf_at[lost_word]) repaired.push_back(vrfs[i]);
      quiet_sweep(repaired, 8);
      reg_read(REG_ECC_CORRECTED, corrected);
      reg_read(REG_ECC_UNCORRECTABLE, uncorrectable);
      if (corrected != 0 || uncorrectable != 0) begin
        fail($sformatf("target leaves after the next pass: ECC_CORRECTED %0d ECC_UNCORRECTABLE %0d",
                       corrected, uncorrectable));
      end else begin
        pass();
      end
      foreach (repaired[i]) check_tree(repaired[i], FAM_V4, shape);
    end
    if (lost_word >= 0) begin
      longint unsigned errors_before[LANES] = error_responses;
      for (int l = 0; l < LANES; l++) begin
        error_node[l] = '{valid: 1'b1, vrf: vrf_at[lost_word], family: FAM_V4, stage: LAST_STAGE,
                          ptr: lost_word};
      end
      quiet_sweep('{vrf_at[lost_word]}, 8);
      errors_clear();
      for (int l = 0; l < LANES; l++) begin
        if (error_responses[l] == errors_before[l]) fail($sformatf("lane %0d: no lookup met the lost word", l));
        else pass();
      end
    end
    u_axil.delay_pct = 30;
  endtask

  // COMPLETION WRITES AFTER AN ERROR
  // The first completion write of a batch is answered SLVERR, so the batch
  // waits behind it until the restart. With a batch of one, the write after
  // the restart holds exactly the kept completion. With a lead of commands
  // that leaves the completion index two places before the ring end, or
  // before a 4 KB boundary of a ring of 512, the burst after the restart
  // stops there and the rest follows in a second burst.
  typedef struct {
    int unsigned first;
    int unsigned beats;
  } cpl_burst_t;

  cpl_burst_t cpl_bursts[PARTS][$];

  always @(posedge clk) begin
    if (rst_n && m_axi_awvalid && m_axi_awready && cpl_ring_of(m_axi_awaddr) >= 0) begin
      cpl_bursts[cpl_ring_of(m_axi_awaddr)].push_back('{
          first: int'((m_axi_awaddr - cpl_base[cpl_ring_of(m_axi_awaddr)]) >> 4),
          beats: int'(m_axi_awlen) + 1});
    end
  end

  task automatic cpl_restart_case(int unsigned p, int unsigned vrf, int unsigned lead,
                                  int unsigned batch);
    logic [31:0] data;
    longint unsigned start;
    int unsigned stored;
    int unsigned size = cpl_size[p];
    int unsigned room = (size < 256) ? size - lead % size : 256 - lead % 256;  // to the end or page
    map_vrf(vrf, p, 1'b1);
    for (int i = 0; i < lead; i++) begin
      ins(p, vrf, FAM_V4, ip4(10 + i / 256, p, i % 256, 0), 24, 20'(i));
      wait_partition(p);
    end
    repeat (100) @(posedge clk);
    reg_expect(preg(p, P_CPL_PROD), lead % size, 32'hFFFF, "CPL_PROD after the lead");

    u_mem.arm_write_error(cpl_base[p], cpl_base[p] + 64'(16 * size), 0);
    stored = stored_count[p];
    for (int i = 0; i < batch; i++) begin
      ins(p, vrf, FAM_V4, ip4(10 + (lead + i) / 256, p, (lead + i) % 256, 0), 24, 20'(lead + i),
          i == batch - 1);
    end
    start = cyc;
    do begin
      reg_read(REG_RING_STOPPED, data);
      kick();
      if (cyc - start > 50000) finish_fail($sformatf("RING_STOPPED bit %0d never set", p));
    end while (!data[p]);
    reg_expect(preg(p, P_STATUS), 32'h5, 32'h7, "STATUS after the failed write (STOPPED, SLVERR)");

    // Every command of the batch runs to its end while the partition is held
    repeat (3000) @(posedge clk);
    kick();
    if (stored_count[p] != stored || submitted[p].size() != batch) begin
      fail($sformatf(
           "partition %0d: %0d completions stored and %0d left after the failed write, expected 0 and %0d",
           p,
           stored_count[p] - stored,
           submitted[p].size(),
           batch
           ));
    end
    reg_expect(preg(p, P_CPL_PROD), lead % size, 32'hFFFF, "CPL_PROD held at the failed write");

    reg_write(REG_IRQ_STATUS, IRQ_RING_ERROR);
    cpl_bursts[p].delete();
    reg_write(preg(p, P_CTRL), CTRL_ENABLE | CTRL_RESTART);
    wait_partition(p);
    if (cpl_bursts[p].size() == 0 || cpl_bursts[p][0].first != lead % size ||
        cpl_bursts[p][0].beats != ((batch < room) ? batch : room)) begin
      fail($sformatf("partition %0d: first burst after the restart of %0d at %0d, expected %0d at %0d",
                     p, (cpl_bursts[p].size() != 0) ? cpl_bursts[p][0].beats : 0,
                     (cpl_bursts[p].size() != 0) ? cpl_bursts[p][0].first : 0,
                     (batch < room) ? batch : room, lead % size));
    end
    repeat (100) @(posedge clk);
    reg_expect(preg(p, P_STATUS), 32'h0, 32'h1, "STATUS.STOPPED after the restart");
    reg_expect(preg(p, P_CPL_PROD), (lead + batch) % size, 32'hFFFF, "CPL_PROD after the restart");
  endtask

  task automatic test_cpl_restart();
    start_test(5, 4);
    cpl_restart_case(1, 150, 0, 1);
    cpl_restart_case(2, 151, 14, 4);
    ring_setup(3, 5, 9);
    cpl_restart_case(3, 156, 254, 4);
    expect_status_count(ST_SUCCESS, 277);
    sweep('{150, 151, 156}, 4);
  endtask

  // RING ENABLED AGAIN WITH A WRITE IN FLIGHT
  // Write responses take 400 cycles. Once the completion has landed, the
  // ring is set up again before its response returns. That response belongs
  // to the old ring and moves no index of the new one, and the next
  // completion is written at index 0 with phase 1.
  task automatic test_cpl_reenable();
    int unsigned vrf = 152;
    longint unsigned start;
    start_test(5, 5);
    map_vrf(vrf, 1, 1'b1);
    ins(1, vrf, FAM_V4, ip4(10, 1, 0, 0), 24, 20'd1);
    wait_partition(1);
    repeat (100) @(posedge clk);
    reg_expect(preg(1, P_CPL_PROD), 1, 32'hFFFF, "CPL_PROD after the first command");

    hold_cpl[1] = 1'b1;
    u_mem.set_latency(2, 400, 0, 0);
    ins(1, vrf, FAM_V4, ip4(10, 1, 1, 0), 24, 20'd2);
    start = cyc;
    while (stored_count[1] != 2) begin
      @(posedge clk);
      if (cyc - start > 50000) finish_fail("second completion never written");
    end
    start = cyc;
    unread[1].delete();
    ring_setup(1, 5, 5);
    if (cyc - start > 300) begin
      fail($sformatf("ring set up again only %0d cycles after the write", cyc - start));
    end
    repeat (800) @(posedge clk);
    reg_expect(preg(1, P_CPL_PROD), 0, 32'hFFFF, "CPL_PROD of the new ring after the old response");
    reg_expect(preg(1, P_STATUS), 32'h0, 32'h7, "STATUS after the old write's response");

    hold_cpl[1] = 1'b0;
    u_mem.set_backpressure(100, 2, 2);
    ins(1, vrf, FAM_V4, ip4(10, 1, 2, 0), 24, 20'd3);
    wait_partition(1);
    repeat (100) @(posedge clk);
    reg_expect(preg(1, P_CPL_PROD), 1, 32'hFFFF, "CPL_PROD of the new ring after its first write");
    expect_status_count(ST_SUCCESS, 3);
    sweep('{vrf}, 4);
  endtask

  // COMMAND READ AT A PAGE BOUNDARY
  // A ring of 256 commands spans two 4 KB pages. With the queue empty and
  // CMD_CONS at 125, eight commands are rung at once: the first read stops
  // at the page boundary after three commands and the next starts at 128.
  task automatic test_fetch_page();
    int unsigned vrf = 153;
    int unsigned first_fetch;
    bit at_boundary = 1'b0;
    start_test(8, 5);
    for (int i = 0; i < 125; i++) ins(0, vrf, FAM_V4, ip4(20, i, 0, 0), 16, 20'(i));
    wait_commands();
    reg_expect(preg(0, P_CMD_CONS), 125, 32'hFFFF, "CMD_CONS after 125 commands");

    first_fetch = fetches[0].size();
    for (int i = 125; i < 133; i++) ins(0, vrf, FAM_V4, ip4(20, i, 0, 0), 16, 20'(i), i == 132);
    wait_commands();
    reg_expect(preg(0, P_CMD_CONS), 133, 32'hFFFF, "CMD_CONS after 133 commands");
    for (int i = first_fetch; i < fetches[0].size(); i++) begin
      int unsigned last = fetches[0][i].first + fetches[0][i].beats / 2 - 1;
      if (fetches[0][i].first / 128 != last / 128) begin
        fail($sformatf(
             "read of commands %0d to %0d crosses a 4 KB boundary", fetches[0][i].first, last));
      end
      if (fetches[0][i].first == 125 && fetches[0][i].beats == 6) at_boundary = 1'b1;
    end
    if (!at_boundary) fail("no read of the three commands from 125 to the page boundary");
    expect_status_count(ST_SUCCESS, 133);
    sweep('{vrf}, 4);
  endtask

  // ONE COPY BAD AT EACH OF TWO LEVELS
  // The root node of a two-level tree is bad in copy 0 and its first leaf
  // in copy 1, so each word is clean in one copy. A command on a key of
  // that leaf probes again with both lanes on the key. Lane 0 stops at the
  // root and lane 1 reads the leaf uncorrectable, so the command stops with
  // ECC error before any write and the VRF is faulted.
  task automatic test_ecc_split_copies();
    int unsigned vrf = 154;
    int unsigned leaf_stage = CFG.stages - 1;
    int unsigned grown = 0;
    int unsigned hits_before;
    int unsigned leaf_ptr;
    logic [ADDR_W-1:0] separator;
    logic [KEY_W-1:0] key;
    hem_root_t root;
    hem_node_t parent;
    hem_node_t leaf;
    route_t route;
    longint unsigned errors_seen[LANES];
    start_test();
    ecc_setup();

    // Two levels
    root = root_of(0, vrf, FAM_V4);
    while (!root.valid || root.stage == leaf_stage) begin
      insert_route(0, grow_route(vrf, FAM_V4));
      wait_commands();
      grown++;
      root = root_of(0, vrf, FAM_V4);
      if (grown > 300) finish_fail("vrf 154: no second level after 300 inserts");
    end
    if (root.stage != leaf_stage - 1) begin
      fail($sformatf("vrf 154: root at stage %0d after a root split", root.stage));
      return;
    end
    parent = written_node(root.stage, FAM_V4, int'(root.ptr));
    leaf_ptr = int'(parent.children[0]);
    separator = parent.entries[0].addr;
    leaf = written_node(leaf_stage, FAM_V4, leaf_ptr);
    key = KEY_W'(leaf.entries[0].addr[31:0]);

    // Leaf bad in copy 1
    hits_before = inject_hits;
    inject_arm(TARGET_NODE, 1, leaf_stage, int'(FAM_V4), 1'b0, leaf_ptr, 2);
    ins(0, vrf, FAM_V4, key, 32, 20'h54001);
    wait_commands();
    inject.armed = 1'b0;
    if (inject_hits == hits_before) begin
      fail($sformatf("vrf 154: leaf %0d not written in place", leaf_ptr));
      return;
    end

    // Root bad in copy 0, written when a leaf above the separator splits
    hits_before = inject_hits;
    inject_arm(TARGET_NODE, 0, root.stage, int'(FAM_V4), 1'b0, int'(root.ptr), 2);
    for (int i = 0; i < 400 && inject.armed; i++) begin
      route = grow_route(vrf, FAM_V4);
      if (ADDR_W'(route.prefix[31:0]) <= separator) continue;
      insert_route(0, route);
      wait_commands();
    end
    inject.armed = 1'b0;
    if (inject_hits == hits_before) begin
      fail("vrf 154: root not rewritten by the inserts above the separator");
      return;
    end
    if (root_of(0, vrf, FAM_V4) != root ||
        written_node(root.stage, FAM_V4, int'(root.ptr)).children[0] != PTR_W'(leaf_ptr)) begin
      fail("vrf 154: root or its first leaf moved while the flips were planted");
      return;
    end

    // Lookups answer error on both lanes
    error_node[0] = '{valid: 1'b1, vrf: vrf, family: FAM_V4, stage: root.stage, ptr: root.ptr};
    error_node[1] = '{valid: 1'b1, vrf: vrf, family: FAM_V4, stage: leaf_stage, ptr: leaf_ptr};
    errors_seen = error_responses;
    sweep('{vrf}, 8);
    if (error_responses[0] == errors_seen[0] || error_responses[1] == errors_seen[1]) begin
      fail($sformatf("vrf 154: %0d and %0d error answers on lanes 0 and 1",
                     error_responses[0] - errors_seen[0], error_responses[1] - errors_seen[1]));
    end

    // The command stops before any write
    reg_write(REG_IRQ_STATUS, IRQ_FAULT);
    submit_refused(0, OP_INSERT, FAM_V4, vrf, key, 32);
    wait_commands();
    expect_fault(vrf, 1'b1, 1, vrf, "insert under a root bad in copy 0 into a leaf bad in copy 1");
    expect_irq_fault("insert under a root bad in copy 0 into a leaf bad in copy 1");
    sweep('{vrf}, 8);
    errors_clear();
    if (special_status.num() != 0) begin
      fail($sformatf("%0d predicted completions never seen", special_status.num()));
    end
  endtask

  // TWO-LEAF INSERT STOPPED AT ITS START PASS
  // The leaves on either side of a separator of the root are both full, so
  // the insert's boundary pass splits its leaf and rewrites the root, and
  // the words of the start pass are admitted with it and held. The root is
  // written with flips in both copies, so the start pass meets it
  // uncorrectable after the boundary pass has written. The insert completes
  // as partly applied, its held words go back, and the VRF is faulted.
  // Every lookup of the family then answers error on both lanes.
  task automatic test_insert_held_partial();
    int unsigned vrf = 155;
    logic family = FAM_V4;
    int unsigned full = max_entries(CFG, family);
    int unsigned hits_before;
    int unsigned faulted;
    bit found = 1'b0;
    tree_shape_t shape;
    hem_node_t node;
    hem_node_t left;
    hem_node_t right;
    order_key_t separator;
    order_key_t start_key;
    order_key_t end_key;
    search_t start_search;
    search_t end_search;
    tree_addr_t start;
    int unsigned len;
    int unsigned root_ptr;
    int id;
    start_test();
    tree_test_defaults();
    ecc_setup();
    damaged.delete();
    reg_write(REG_IRQ_ENABLE, FAULT_IRQ_BIT);
    grow_to(family, vrf, LAST_PARENT, -1, 1'b0, shape);
    if (shape.root_stage != int'(LAST_PARENT)) begin
      fail($sformatf("vrf %0d: root in stage %0d, planned %0d", vrf, shape.root_stage, LAST_PARENT));
      return;
    end
    root_ptr = shape.ptrs[LAST_PARENT][0];
    node = mirror_node(0, family, LAST_PARENT, root_ptr);

    // A route over a separator of the root, both its leaves filled
    for (int index = 0; index < int'(node.count) && !found; index++) begin
      separator = entry_key(node, index);
      left = leaf_node(family, node.children[index]);
      right = leaf_node(family, node.children[index+1]);
      found = span_route(vrf, family, separator, entry_key(left, 0),
                         entry_key(right, right.count - 1), start, len);
    end
    if (!found) begin
      fail($sformatf("vrf %0d: no route spans a separator of the root", vrf));
      return;
    end
    start_key = {start, CODE_W'(len)};
    end_key   = {start + block_size(family, len), CODE_W'(0)};
    fill_leaf(vrf, family, start_key, full, shape);
    fill_leaf(vrf, family, end_key, full, shape);
    search_tree(vrf, family, start_key, start_search);
    search_tree(vrf, family, end_key, end_search);
    if (start_search.leaf < 0 || end_search.leaf < 0 || start_search.leaf == end_search.leaf ||
        start_search.leaf_count != int'(full) || end_search.leaf_count != int'(full) ||
        shape.root_stage != int'(LAST_PARENT) || shape.ptrs[LAST_PARENT][0] != root_ptr) begin
      fail($sformatf("vrf %0d: set-up missed, leaves %0d and %0d holding %0d and %0d entries",
                     vrf, start_search.leaf, end_search.leaf, start_search.leaf_count,
                     end_search.leaf_count));
      return;
    end

    // The root's rewrite takes the flips
    id = model.table_id(vrf, family);
    error_expected[0][id] = ERR_ONLY;
    error_expected[1][id] = ERR_ONLY;
    hits_before = inject_hits;
    inject_arm(TARGET_NODE, BOTH_LANES, LAST_PARENT, int'(family), 1'b0, root_ptr, 2);
    ecc_case(route_cmd(OP_INSERT, family, vrf, start, len, 20'h7E001), ST_PARTIAL, 1'b1,
             "two-leaf insert whose start pass meets the root rewritten by its boundary pass");
    inject.armed = 1'b0;
    if (inject_hits == hits_before || inject_hit_address != root_ptr) begin
      fail($sformatf("vrf %0d: flips landed in word %0d, the root is %0d", vrf,
                     inject_hit_address, root_ptr));
    end
    errors_clear();
    if (special_status.num() != 0) begin
      fail($sformatf("%0d predicted completions never seen", special_status.num()));
    end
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

  `include "hem_top_grant_tests.svh"

  initial
    forever begin
      wait (test_go == COV_TEST_BASE + 4);
      test_scrub_grant();
      test_go = 0;
    end

  `include "hem_top_random_tests.svh"

  initial
    forever begin
      wait (test_go == COV_TEST_BASE + 5);
      test_random_accounts();
      test_go = 0;
    end

  initial
    forever begin
      wait (test_go == COV_TEST_BASE + 6);
      test_cpl_restart();
      test_go = 0;
    end

  initial
    forever begin
      wait (test_go == COV_TEST_BASE + 7);
      test_cpl_reenable();
      test_go = 0;
    end

  initial
    forever begin
      wait (test_go == COV_TEST_BASE + 8);
      test_fetch_page();
      test_go = 0;
    end

  initial
    forever begin
      wait (test_go == COV_TEST_BASE + 9);
      test_ecc_split_copies();
      test_go = 0;
    end

  initial
    forever begin
      wait (test_go == COV_TEST_BASE + 10);
      test_insert_held_partial();
      test_go = 0;
    end
