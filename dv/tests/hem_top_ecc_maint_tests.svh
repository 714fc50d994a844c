  // ECC ON MAINTENANCE READS
  // A word with two flipped bits is planted in one replica or in both, and
  // a command that reads it runs with both lanes looking up in and around
  // its range. A word bad in one replica is read from the other, so the
  // command completes as success. A word bad in both stops the command
  // before its first write with ECC error, faults the VRF, and is counted
  // and logged like a lookup's error. Lookups that read the word answer
  // error on the lanes whose replica holds it, and never a next hop taken
  // from it.
  localparam int unsigned ECC_MAINT_TEST_BASE = 4000;
  localparam int unsigned ECC_MAINT_VRF = 200;

  string ecc_maint_tests[$] = '{
      "ecc_delete_borrow",
      "ecc_delete_merge",
      "ecc_replace_default",
      "ecc_replace_ovf",
      "ecc_insert_one_replica"
  };

  // Dispatch number of a test of this list, 0 when it is not one
  function automatic int unsigned ecc_maint_number(string name);
    foreach (ecc_maint_tests[i]) if (ecc_maint_tests[i] == name) return ECC_MAINT_TEST_BASE + i + 1;
    return 0;
  endfunction

  // DAMAGED WORD
  // Lookups of the VRF and family on a damaged lane whose search reads the
  // word answer error, and only error, outside a command's window. Inside
  // it they may also give the model's answer, because the command can move
  // the search off the word or write it again. A write of the word in a
  // lane's replica heals that lane.
  typedef struct {
    bit             valid;
    inject_target_e target;
    bit [LANES-1:0] lanes;
    bit [LANES-1:0] healed;
    int unsigned    vrf;
    logic           family;
    int unsigned    stage;
    int unsigned    ptr;  // node pointer, or the table address of a default entry
  } maint_damage_t;

  maint_damage_t   maint_damage;
  bit              maint_window = 1'b0;
  longint unsigned maint_upto   [LANES] = '{0, 0};

  function automatic bit maint_reads(hem_req_t req);
    if (req.vrf != maint_damage.vrf || req.family != maint_damage.family) return 1'b0;
    if (maint_damage.target == TARGET_DEFAULT) return 1'b1;
    return path_reads(req, maint_damage.stage, maint_damage.ptr);
  endfunction

  always @(posedge clk) begin
    for (int l = 0; l < LANES; l++) begin
      for (int i = 0; i < expected[l].size(); i++) begin
        automatic hem_ref_lookup lookup = expected[l][i];
        if (lookup.accept_cycle <= maint_upto[l]) continue;
        maint_upto[l] = lookup.accept_cycle;
        if (!maint_damage.valid || !maint_damage.lanes[l] || maint_damage.healed[l]) continue;
        if (!maint_reads(lookup.req)) continue;
        if (!maint_window) lookup.answers.delete();
        lookup.answers.push_back(ERROR_ANSWER);
      end
    end
  end

  `define HEM_MAINT_NODE_RAM(l, s, f) dut.g_lane[l].u_lane.g_stage[s].g_used.u_stage.g_family[f].g_mem.u_mem.u_ram
  `define HEM_MAINT_DEFAULT_RAM(l) dut.g_lane[l].u_lane.u_result.u_default_table

  for (genvar l = 0; l < LANES; l++) begin : g_maint_heal
    always @(posedge clk) begin
      if (maint_damage.valid && maint_damage.target == TARGET_DEFAULT &&
          `HEM_MAINT_DEFAULT_RAM(l).en_i && `HEM_MAINT_DEFAULT_RAM(l).write_i &&
          int'(`HEM_MAINT_DEFAULT_RAM(l).addr_i) == maint_damage.ptr) begin
        maint_damage.healed[l] = 1'b1;
      end
    end

    for (genvar s = 0; s < CFG.stages; s++) begin : g_stage
      for (genvar f = 0; f < 2; f++) begin : g_family
        if (has_memory(CFG, 1'(f), s)) begin : g_mem
          always @(posedge clk) begin
            if (maint_damage.valid && maint_damage.target == TARGET_NODE &&
                maint_damage.stage == s && maint_damage.family == 1'(f) &&
                `HEM_MAINT_NODE_RAM(l, s, f).en_i && `HEM_MAINT_NODE_RAM(l, s, f).write_i &&
                int'(`HEM_MAINT_NODE_RAM(l, s, f).addr_i) == maint_damage.ptr) begin
              maint_damage.healed[l] = 1'b1;
            end
          end
        end
      end
    end
  end

  `undef HEM_MAINT_NODE_RAM
  `undef HEM_MAINT_DEFAULT_RAM

  function automatic string lanes_name(int unsigned lane);
    return (lane == BOTH_LANES) ? "both replicas" : $sformatf("the replica of lane %0d", lane);
  endfunction

  // Lookups stop and drain while a word is planted, so that none is in
  // flight when its word turns bad.
  task automatic maint_quiet();
    traffic_on = 1'b0;
    walk_traffic_on = 1'b0;
    wait_lookups();
  endtask

  function automatic void maint_mark(inject_target_e target, int unsigned lane, int unsigned vrf,
                                     logic family, int unsigned stage, int unsigned ptr);
    maint_damage.valid = 1'b1;
    maint_damage.target = target;
    maint_damage.vrf = vrf;
    maint_damage.family = family;
    maint_damage.stage = stage;
    maint_damage.ptr = ptr;
    for (int l = 0; l < LANES; l++) begin
      maint_damage.lanes[l] = lane == BOTH_LANES || lane == l;
      maint_damage.healed[l] = 1'b0;
    end
  endfunction

  task automatic maint_start();
    start_test();
    tree_test_defaults();
    ecc_setup();
    maint_damage.valid = 1'b0;
    maint_window = 1'b0;
    reg_write(REG_IRQ_ENABLE, FAULT_IRQ_BIT);
  endtask

  // Lookups on both lanes over the hot ranges and the VRF, for a while.
  task automatic maint_traffic(int unsigned vrf, int unsigned cycles);
    gen.traffic_vrfs = '{vrf};
    walk_traffic_on = 1'b1;
    repeat (cycles) @(posedge clk);
  endtask

  // The command under test runs inside the window, with lookups going on
  // before, during and after it.
  task automatic maint_command(hem_cmd_t cmd, int status, int unsigned vrf);
    maint_traffic(vrf, 200);
    maint_window = 1'b1;
    repeat (LATENCY + 2) @(posedge clk);
    if (status != ST_SUCCESS) expect_status(cmd, status);
    submit(CASE_PART, cmd);
    wait_stored(CASE_PART);
    repeat (LATENCY + FRAME) @(posedge clk);
    maint_window = 1'b0;
    repeat (300) @(posedge clk);
    maint_quiet();
  endtask

  // After an error in both replicas: the VRF is faulted with the interrupt,
  // the log names the word, and the count holds at least one error more
  // than the lookups that answered error since the clear.
  task automatic maint_fault_checks(int unsigned vrf, int unsigned faulted_before,
                                    longint unsigned lookup_errors, int unsigned source,
                                    int unsigned word, string what);
    logic [31:0] status;
    logic [31:0] logged;
    logic [31:0] count;
    fault_expect(vrf, 1'b1, faulted_before + 1, what);
    fault_irq_expect(1'b1, what);
    reg_read(REG_ECC_LOG_STATUS, status);
    reg_read(REG_ECC_LOG_WORD, logged);
    if (!status[0] || status[12:8] != 5'(source) || logged[16:0] != 17'(word)) begin
      fail($sformatf("%s: ECC_LOG_STATUS 0x%08h ECC_LOG_WORD 0x%08h, expected source %0d word %0d",
                     what, status, logged, source, word));
    end else begin
      pass();
    end
    reg_read(REG_ECC_UNCORRECTABLE, count);
    if (longint'(count) <= longint'(lookup_errors)) begin
      fail($sformatf("%s: ECC_UNCORRECTABLE %0d with %0d lookups answered error, none from the command",
                     what, count, lookup_errors));
    end else begin
      pass();
    end
  endtask

  // After an error in one replica: no fault, and no new faulted VRF.
  task automatic maint_clean_checks(int unsigned vrf, int unsigned faulted_before, string what);
    fault_expect(vrf, 1'b0, faulted_before, what);
    fault_irq_expect(1'b0, what);
  endtask

  function automatic longint unsigned lookup_errors();
    return error_responses[0] + error_responses[1];
  endfunction

  // The case means something only if lookups met the bad word on every
  // lane whose replica holds it.
  longint unsigned maint_errors_start[LANES];

  function automatic void maint_count_start();
    for (int l = 0; l < LANES; l++) maint_errors_start[l] = error_responses[l];
  endfunction

  function automatic void maint_seen(string what);
    for (int l = 0; l < LANES; l++) begin
      if (!maint_damage.lanes[l]) continue;
      if (error_responses[l] == maint_errors_start[l]) begin
        fail($sformatf("%s: no lookup on lane %0d met the bad word", what, l));
      end else begin
        pass();
      end
    end
  endfunction

  // DELETE THAT REPAIRS FROM A DAMAGED SIBLING
  // A two-level tree grown in address order leaves its leaves at the
  // minimum. A two-address route R is added to a leaf A that has a left
  // sibling, and A is trimmed to one over the minimum, so that deleting R
  // (one pass, no walk) leaves A under its minimum. The sibling is set to
  // the count that makes the repair a borrow or a merge, then written once
  // more (a filler added and deleted) with the flips armed.
  function automatic hem_cmd_t hot_cmd(hem_cmd_t cmd);
    hot_ranges.delete();
    hot_ranges.push_back('{vrf: cmd.vrf, family: cmd.family,
                           prefix: to_addr(cmd.family, cmd.prefix), len: cmd.len});
    return cmd;
  endfunction

  function automatic void hot_leaf(int unsigned vrf, logic family, hem_node_t leaf);
    tree_addr_t  first = leaf.entries[0].addr;
    tree_addr_t  last = leaf.entries[leaf.count-1].addr;
    int unsigned bits = 1;
    while (bits < tree_bits(family) && (tree_addr_t'(1) << bits) <= last - first) bits++;
    hot_ranges.push_back('{vrf: vrf, family: family, prefix: tree_to_addr(family, first),
                           len: tree_bits(family) - bits});
  endfunction

  task automatic sibling_case(logic family, bit merge, int unsigned lane, int unsigned vrf);
    int unsigned minimum = min_entries(CFG, family);
    string       what = $sformatf("vrf %0d %s: delete repaired by a %s, flips in %s", vrf,
                                  family_name(family), merge ? "merge" : "borrow", lanes_name(lane));
    tree_shape_t shape;
    tree_shape_t prior;
    locate_t     at;
    hem_node_t   root_node;
    tree_addr_t  start;
    int unsigned len;
    tree_addr_t  filler_start;
    int unsigned filler_len;
    order_key_t  keep[$];
    hem_cmd_t    cmd;
    hem_cmd_t    filler;
    leaf_fate_e  fate;
    int          sibling;
    int unsigned faulted;
    int unsigned hits_before;
    longint unsigned errors_before;
    bit          ok;
    bit          found = 1'b0;

    note($sformatf("=== %s", what));
    gen.traffic_vrfs = '{vrf};
    grow_to(family, vrf, LAST_PARENT, -1, 1'b0, shape);
    while (shape.root_stage == int'(LAST_PARENT) && shape.nodes[LAST_PARENT][0].count < 3) begin
      grow_step(family, vrf, shape);
    end

    // Route R in the second child of the root
    root_node = mirror_node(0, family, LAST_PARENT, shape.ptrs[LAST_PARENT][0]);
    locate(vrf, family, entry_key(leaf_node(family, root_node.children[1]), 0), at);
    if (pair_filler(vrf, family, at, 0, int'(at.leaf_node.count), 1'b1, start, len)) begin
      strict_command(route_cmd(OP_INSERT, family, vrf, start, len, 20'h7A000), shape);
      found = last_ok();
    end
    if (!found) begin
      fail($sformatf("%s: no room for the route in leaf %0d", what, at.leaf));
      return;
    end
    keep = '{{start, CODE_W'(len)}, {start + block_size(family, len), CODE_W'(0)}};
    set_leaf(vrf, family, keep[0], minimum + 1, keep, shape, ok);

    // Sibling at its count, then written once more with the flips
    locate(vrf, family, keep[0], at);
    sibling = sibling_ptr(at, leaf_takes_right(at));
    if (ok && sibling >= 0) begin
      order_key_t probe = first_key_of(family, sibling);
      set_leaf(vrf, family, probe, merge ? minimum : minimum + 2, keep, shape, ok);
      locate(vrf, family, probe, at);
      if (ok) ok = pair_filler(vrf, family, at, 0, int'(at.leaf_node.count), 1'b0, filler_start,
                               filler_len);
      if (ok) begin
        strict_command(route_cmd(OP_INSERT, family, vrf, filler_start, filler_len, 20'h7A001),
                       shape);
        ok = last_ok();
      end
      if (ok) begin
        maint_quiet();
        hits_before = inject_hits;
        inject_arm(TARGET_NODE, lane, LAST_STAGE, int'(family), 1'b1, 0, 2);
        strict_command(route_cmd(OP_DELETE, family, vrf, filler_start, filler_len, 20'h0), shape);
        inject.armed = 1'b0;
        ok = last_ok() && inject_hits != hits_before;
      end
    end

    // The shape the case needs
    locate(vrf, family, keep[0], at);
    sibling = sibling_ptr(at, leaf_takes_right(at));
    fate = leaf_fate(family, at, 2, -1, 0);
    if (!ok || sibling != int'(inject_hit_address) ||
        fate != (merge ? (leaf_takes_right(at) ? FATE_MERGE_RIGHT : FATE_MERGE_LEFT) :
                         (leaf_takes_right(at) ? FATE_BORROW_RIGHT : FATE_BORROW_LEFT))) begin
      fail($sformatf("%s: set-up gave leaf %0d of %0d entries, %s, sibling %0d, flips in word %0d",
                     what, at.leaf, at.leaf_node.count, fate_name(fate), sibling,
                     inject_hit_address));
      return;
    end
    note($sformatf("%s: leaf %0d of %0d entries, %s, sibling %0d of %0d entries holds the flips",
                   what, at.leaf, at.leaf_node.count, fate_name(fate), sibling,
                   leaf_count_of(family, sibling)));
    maint_mark(TARGET_NODE, lane, vrf, family, LAST_STAGE, sibling);

    // The delete under test
    cmd = hot_cmd(route_cmd(OP_DELETE, family, vrf, start, len, 20'h0));
    hot_leaf(vrf, family, leaf_node(family, sibling));
    hot_leaf(vrf, family, at.leaf_node);
    fault_count(faulted);
    ecc_clear();
    errors_before = lookup_errors();
    prior = shape;
    maint_count_start();
    maint_command(cmd, (lane == BOTH_LANES) ? ST_ECC_ERROR : ST_SUCCESS, vrf);
    maint_seen(what);
    check_tree(vrf, family, shape);
    check_values(vrf, family);
    if (lane == BOTH_LANES) begin
      if (shape.nodes[LAST_STAGE].size() != prior.nodes[LAST_STAGE].size() ||
          shape.entries != prior.entries) begin
        fail($sformatf("%s: the tree changed (%0d leaves and %0d entries, %0d and %0d before)",
                       what, shape.nodes[LAST_STAGE].size(), shape.entries,
                       prior.nodes[LAST_STAGE].size(), prior.entries));
      end else begin
        pass();
      end
      maint_fault_checks(vrf, faulted, lookup_errors() - errors_before,
                         class_of(family, LAST_STAGE), sibling, what);
    end else begin
      if (shape.nodes[LAST_STAGE].size() != prior.nodes[LAST_STAGE].size() - (merge ? 1 : 0)) begin
        fail($sformatf("%s: %0d leaves after the delete, %0d before", what,
                       shape.nodes[LAST_STAGE].size(), prior.nodes[LAST_STAGE].size()));
      end else begin
        pass();
      end
      maint_clean_checks(vrf, faulted, what);
    end
    quiet_sweep('{vrf}, 8);
    maint_damage.valid = 1'b0;
  endtask

  task automatic sibling_cases(bit merge);
    int unsigned vrf = ECC_MAINT_VRF;
    maint_start();
    for (int f = 0; f < 2; f++) begin
      for (int unsigned lane = 0; lane <= BOTH_LANES; lane++) begin
        sibling_case(1'(f), merge, lane, vrf);
        vrf++;
      end
    end
    maint_quiet();
    if (special_status.num() != 0) begin
      fail($sformatf("%0d predicted completions never seen", special_status.num()));
    end
  endtask

  task automatic test_ecc_delete_borrow();
    sibling_cases(1'b0);
  endtask

  task automatic test_ecc_delete_merge();
    sibling_cases(1'b1);
  endtask

  // REPLACE OVER A DAMAGED DEFAULT ENTRY
  // The default route is inserted with the flips armed on the default
  // table, so its entry is bad in one replica or both, and every lookup of
  // the VRF and family reads it. A replace of the default route reads the
  // entry to find the route: from the good replica it completes as success
  // and writes the entry again, which heals it, and with both replicas bad
  // it completes as ECC error. A replace of an overflow route reads only
  // the overflow table, which has no check bits, so it completes as success
  // over a bad default entry, while the lookups that read the entry go on
  // answering error.
  function automatic route_t cover_route(int unsigned vrf, logic family);
    if (family == FAM_V4) return r4(vrf, ip4(10, vrf % 256, 0, 0), 16, 20'(20'h51000 + vrf));
    return r6(vrf, 128'h2001_0db8 << 96 | 128'(vrf) << 64, 64, 20'(20'h61000 + vrf));
  endfunction

  task automatic plant_default(int unsigned vrf, logic family, int unsigned lane,
                               output bit planted);
    int unsigned hits_before = inject_hits;
    int unsigned address = int'(family) * VRFS + vrf;
    maint_quiet();
    inject_arm(TARGET_DEFAULT, lane, 0, 0, 1'b0, address, 2);
    ins(CASE_PART, vrf, family, '0, 0, 20'(20'h0D000 + vrf));
    wait_commands();
    inject.armed = 1'b0;
    planted = inject_hits != hits_before;
    if (!planted) begin
      fail($sformatf("vrf %0d family %0d: no default table write to flip", vrf, family));
      return;
    end
    maint_mark(TARGET_DEFAULT, lane, vrf, family, 0, address);
  endtask

  task automatic default_case(logic family, int unsigned lane, int unsigned vrf);
    string           what = $sformatf("vrf %0d %s: replace of the default route, flips in %s", vrf,
                                      family_name(family), lanes_name(lane));
    route_t          covering = cover_route(vrf, family);
    hem_cmd_t        cmd;
    int unsigned     faulted;
    longint unsigned errors_before;
    bit              planted;

    note($sformatf("=== %s", what));
    insert_route(CASE_PART, covering);
    wait_commands();
    plant_default(vrf, family, lane, planted);
    if (!planted) return;

    cmd = hot_cmd(gen.make_cmd(OP_INSERT, family, vrf, '0, 0, 20'(20'h0E000 + vrf)));
    hot_ranges.push_back('{vrf: vrf, family: family, prefix: to_addr(family, covering.prefix),
                           len: covering.len});
    fault_count(faulted);
    ecc_clear();
    errors_before = lookup_errors();
    maint_count_start();
    maint_command(cmd, (lane == BOTH_LANES) ? ST_ECC_ERROR : ST_SUCCESS, vrf);
    maint_seen(what);
    if (lane == BOTH_LANES) begin
      maint_fault_checks(vrf, faulted, lookup_errors() - errors_before, SOURCE_DEFAULT,
                         int'(family) * VRFS + vrf, what);
    end else begin
      if (!maint_damage.healed[0] || !maint_damage.healed[1]) begin
        fail($sformatf("%s: the default entry was not written again in both replicas", what));
      end else begin
        pass();
      end
      maint_clean_checks(vrf, faulted, what);
    end
    quiet_sweep('{vrf}, 8);
    maint_damage.valid = 1'b0;
  endtask

  task automatic ovf_case(int unsigned lane, int unsigned vrf);
    string           what = $sformatf("vrf %0d: replace of an overflow route, flips in %s", vrf,
                                      lanes_name(lane));
    route_t          covering = cover_route(vrf, FAM_V6);
    route_t          ovf = r6(vrf, covering.prefix | 128'h0000_0000_0000_0000_00AB_CD00_0000_0000, 96,
                              20'(20'h6F000 + vrf));
    hem_cmd_t        cmd;
    int unsigned     faulted;
    bit              planted;

    note($sformatf("=== %s", what));
    insert_route(CASE_PART, covering);
    insert_route(CASE_PART, ovf);
    wait_commands();
    plant_default(vrf, FAM_V6, lane, planted);
    if (!planted) return;

    ovf.next_hop = 20'(20'h6F800 + vrf);
    cmd = hot_cmd(gen.make_cmd(OP_INSERT, FAM_V6, vrf, ovf.prefix, ovf.len, ovf.next_hop));
    hot_ranges.push_back('{vrf: vrf, family: FAM_V6, prefix: to_addr(FAM_V6, covering.prefix),
                           len: covering.len});
    fault_count(faulted);
    ecc_clear();
    maint_count_start();
    maint_command(cmd, ST_SUCCESS, vrf);
    maint_seen(what);
    maint_clean_checks(vrf, faulted, what);
    quiet_sweep('{vrf}, 8);
    maint_damage.valid = 1'b0;
  endtask

  task automatic test_ecc_replace_default();
    int unsigned vrf = ECC_MAINT_VRF + 20;
    maint_start();
    for (int f = 0; f < 2; f++) begin
      for (int unsigned lane = 0; lane <= BOTH_LANES; lane++) begin
        default_case(1'(f), lane, vrf);
        vrf++;
      end
    end
    if (special_status.num() != 0) begin
      fail($sformatf("%0d predicted completions never seen", special_status.num()));
    end
  endtask

  task automatic test_ecc_replace_ovf();
    int unsigned vrf = ECC_MAINT_VRF + 30;
    maint_start();
    for (int unsigned lane = 0; lane <= BOTH_LANES; lane++) begin
      ovf_case(lane, vrf);
      vrf++;
    end
  endtask

  // INSERT INTO A LEAF BAD IN ONE REPLICA
  // The search of the insert reads the root leaf, bad in one lane's
  // replica, and takes it from the other. The insert completes as success,
  // rewrites the leaf and faults nothing.
  task automatic test_ecc_insert_one_replica();
    int unsigned vrf = ECC_MAINT_VRF + 40;
    maint_start();
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      for (int f = 0; f < 2; f++) begin
        logic        family = 1'(f);
        string       what = $sformatf("vrf %0d %s: insert into a root leaf with flips in %s", vrf,
                                      family_name(family), lanes_name(lane));
        int unsigned faulted;
        bit          planted;
        hem_cmd_t    cmd;
        note($sformatf("=== %s", what));
        maint_quiet();
        plant_error(TARGET_NODE, lane, family, vrf, 2, planted);
        if (planted) begin
          maint_mark(TARGET_NODE, lane, vrf, family, int'(root_of(lane, vrf, family).stage),
                     inject_hit_address);
          cmd = (family == FAM_V4) ?
              gen.make_cmd(OP_INSERT, family, vrf, ip4(10, vrf % 256, 99, 0), 24, 20'(vrf)) :
              gen.make_cmd(OP_INSERT, family, vrf, 128'h2001_0db8 << 96 | 128'(vrf) << 80 |
                           128'h99 << 64, 64, 20'(vrf));
          cmd = hot_cmd(cmd);
          hot_ranges.push_back('{vrf: vrf, family: family,
                                 prefix: to_addr(family, first_route(vrf, family).prefix),
                                 len: first_route(vrf, family).len});
          fault_count(faulted);
          maint_count_start();
          maint_command(cmd, ST_SUCCESS, vrf);
          maint_seen(what);
          maint_clean_checks(vrf, faulted, what);
          quiet_sweep('{vrf}, 8);
          maint_damage.valid = 1'b0;
        end
        vrf++;
      end
    end
  endtask

  // DISPATCH
  initial
    forever begin
      wait (test_go == ECC_MAINT_TEST_BASE + 1);
      test_ecc_delete_borrow();
      test_go = 0;
    end

  initial
    forever begin
      wait (test_go == ECC_MAINT_TEST_BASE + 2);
      test_ecc_delete_merge();
      test_go = 0;
    end

  initial
    forever begin
      wait (test_go == ECC_MAINT_TEST_BASE + 3);
      test_ecc_replace_default();
      test_go = 0;
    end

  initial
    forever begin
      wait (test_go == ECC_MAINT_TEST_BASE + 4);
      test_ecc_replace_ovf();
      test_go = 0;
    end

  initial
    forever begin
      wait (test_go == ECC_MAINT_TEST_BASE + 5);
      test_ecc_insert_one_replica();
      test_go = 0;
    end
