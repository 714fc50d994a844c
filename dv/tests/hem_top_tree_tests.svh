  `include "hem_tb_tree.svh"

  // TREE TESTS
  localparam int unsigned TREE_TEST_BASE = 1000;
  localparam int unsigned RESERVE_WORDS = 2;  // maintenance reserve per tree class
  localparam int unsigned V4_ENTRY_FIGURE = 561735;  // per-VRF guarantee, full size
  localparam int unsigned V6_ENTRY_FIGURE = 152950;

  string tree_tests[$] = '{
      "tree_grow_shrink",
      "tree_random",
      "tree_many_vrfs",
      "tree_capacity",
      "tree_two_leaf",
      "tree_shared_parent",
      "tree_internal",
      "tree_ecc_partial"
  };

  // STRUCTURE EVENTS
  // Counted per family and stage from the change of the tree shape across
  // one command.
  int unsigned ev_split[2][MAX_STAGES];
  int unsigned ev_merge[2][MAX_STAGES];
  int unsigned ev_borrow_left[2][MAX_STAGES];  // the node took its left sibling's last entry
  int unsigned ev_borrow_right[2][MAX_STAGES];
  int unsigned ev_internal_del[2][MAX_STAGES];  // deleted start entry held in an internal node
  int unsigned ev_root_split[2];
  int unsigned ev_root_shrink[2];
  int top_root_stage[2];  // highest root reached, as the lowest stage

  function automatic void tree_test_defaults();
    foreach (ev_split[f, s]) begin
      ev_split[f][s] = 0;
      ev_merge[f][s] = 0;
      ev_borrow_left[f][s] = 0;
      ev_borrow_right[f][s] = 0;
      ev_internal_del[f][s] = 0;
    end
    ev_root_split = '{0, 0};
    ev_root_shrink = '{0, 0};
    top_root_stage = '{MAX_STAGES, MAX_STAGES};
    model.refusal_allowed = 1'b0;
    model.refused_cmds.delete();
    model.refused_status.delete();
    tree_view_clear();
  endfunction

  function automatic void classify(logic family, bit deleting, tree_shape_t old_shape,
                                   tree_shape_t new_shape);
    int f = int'(family);
    if (new_shape.root_stage >= 0 && new_shape.root_stage < top_root_stage[f]) begin
      top_root_stage[f] = new_shape.root_stage;
    end
    if (old_shape.root_stage >= 0 && new_shape.root_stage >= 0) begin
      if (new_shape.root_stage < old_shape.root_stage) ev_root_split[f]++;
      if (new_shape.root_stage > old_shape.root_stage) ev_root_shrink[f]++;
    end
    for (int s = 0; s < MAX_STAGES; s++) begin
      int unsigned was = old_shape.nodes[s].size();
      int unsigned now = new_shape.nodes[s].size();
      if (!deleting && now > was && was != 0) ev_split[f][s]++;
      if (deleting && now < was && s != old_shape.root_stage) begin
        ev_merge[f][s]++;
      end
      if (deleting && now == was) begin
        for (int i = 0; i + 1 < int'(now); i++) begin
          shape_node_t left_was = old_shape.nodes[s][i];
          shape_node_t right_was = old_shape.nodes[s][i+1];
          shape_node_t left_now = new_shape.nodes[s][i];
          shape_node_t right_now = new_shape.nodes[s][i+1];
          if (left_now.last < left_was.last && right_now.first < right_was.first) begin
            ev_borrow_left[f][s]++;
          end
          if (left_now.last > left_was.last && right_now.first > right_was.first) begin
            ev_borrow_right[f][s]++;
          end
        end
      end
    end
  endfunction

  // Stage of the node that holds an entry, or -1.
  function automatic int entry_stage(int unsigned vrf, logic family, order_key_t key);
    hem_root_t   root = mirror_root(0, vrf, family);
    int unsigned stage;
    int unsigned ptr;
    if (root.valid !== 1'b1) return -1;
    stage = int'(root.stage);
    ptr   = int'(root.ptr);
    forever begin
      hem_node_t   node = mirror_node(0, family, stage, ptr);
      int unsigned rank = 0;
      if ($isunknown(node.count)) return -1;
      for (int unsigned i = 0; i < int'(node.count); i++) begin
        order_key_t here = {node.entries[i].addr, node.entries[i].code};
        if (here == key) return int'(stage);
        if (here < key) rank = i + 1;
      end
      if (stage >= LAST_STAGE) return -1;
      ptr   = int'(node.children[rank]);
      stage = stage + 1;
    end
  endfunction

  function automatic order_key_t start_key(hem_cmd_t cmd);
    addr_t start = to_addr(cmd.family, cmd.prefix) & len_mask(int'(cmd.len));
    logic [ADDR_W-1:0] tree_addr;
    if (cmd.family == FAM_V6) tree_addr = start[127:64];
    else tree_addr = ADDR_W'(start[127:96]);
    return {tree_addr, CODE_W'(cmd.len)};
  endfunction

  // Runs one command alone, then checks the tree it touched and counts what
  // changed in its shape.
  task automatic tree_command(int unsigned p, hem_cmd_t cmd, ref tree_shape_t shape);
    tree_shape_t new_shape;
    bit deleting = cmd.opcode == OP_DELETE;
    int held_in = entry_stage(cmd.vrf, cmd.family, start_key(cmd));
    if (deleting && model.route_exists(
            cmd.vrf, cmd.family, to_addr(cmd.family, cmd.prefix), cmd.len
        )) begin
      int stage = entry_stage(cmd.vrf, cmd.family, start_key(cmd));
      if (stage >= 0 && stage < int'(LAST_STAGE)) ev_internal_del[cmd.family][stage]++;
    end
    submit(p, cmd);
    wait_stored(p);
    if (last_status[p] == ST_UNSUPPORTED) begin
      note($sformatf(
           "status 9 for %s, start entry held in stage %0d of a tree rooted in stage %0d",
           cmd_str(
               cmd
           ),
           held_in,
           shape.root_stage
           ));
    end
    check_tree(cmd.vrf, cmd.family, new_shape);
    classify(cmd.family, deleting, shape, new_shape);
    shape = new_shape;
  endtask

  function automatic void expect_cover(string what, int unsigned count);
    if (count == 0) fail($sformatf("cover point %s never reached", what));
    else pass();
  endfunction

  function automatic void event_report(logic family);
    int f = int'(family);
    string text = $sformatf(
        "EVENTS %s: root splits %0d, root shrinks %0d, top root stage %0d",
        family ? "IPv6" : "IPv4",
        ev_root_split[f],
        ev_root_shrink[f],
        top_root_stage[f]
    );
    $display("%s", text);
    for (int s = first_stage(CFG, family); s < MAX_STAGES; s++) begin
      $display("EVENTS %s stage %0d: splits %0d merges %0d borrows left %0d right %0d %s %0d",
               family ? "IPv6" : "IPv4", s, ev_split[f][s], ev_merge[f][s], ev_borrow_left[f][s],
               ev_borrow_right[f][s], "internal deletes", ev_internal_del[f][s]);
    end
  endfunction

  // Every stage below the highest root saw a split, a merge and a borrow
  // from each side, some internal node an internal delete, and the root
  // grew and shrank.
  function automatic void expect_events(logic family, int unsigned levels_reached);
    int f = int'(family);
    string name = family ? "IPv6" : "IPv4";
    int unsigned top = MAX_STAGES - levels_reached;
    expect_cover($sformatf("%s root split", name), ev_root_split[f]);
    expect_cover($sformatf("%s root shrink", name), ev_root_shrink[f]);
    if (top_root_stage[f] > int'(top)) begin
      fail($sformatf("%s tree reached root stage %0d, planned %0d", name, top_root_stage[f], top));
      return;
    end
    for (int unsigned s = top + 1; s < MAX_STAGES; s++) begin
      expect_cover($sformatf("%s split in stage %0d", name, s), ev_split[f][s]);
      expect_cover($sformatf("%s merge in stage %0d", name, s), ev_merge[f][s]);
      expect_cover($sformatf("%s borrow from the left in stage %0d", name, s),
                   ev_borrow_left[f][s]);
      expect_cover($sformatf("%s borrow from the right in stage %0d", name, s),
                   ev_borrow_right[f][s]);
    end
    begin
      int unsigned internal = 0;
      for (int unsigned s = top; s < LAST_STAGE; s++) internal += ev_internal_del[f][s];
      expect_cover($sformatf("%s delete of an internal entry", name), internal);
    end
  endfunction

  // ROUTE PATTERNS
  // Route i of a run: IPv4 /24 at every other /24 from 10.0.0.0, IPv6 /56
  // at 2001:iiii:iiii::/56 with an even index. A filler sits in the gap
  // after route i (a /26 or a /58) and shares no address with either
  // neighbour, so no command rewrites a range over another route's entries.
  function automatic logic [KEY_W-1:0] spaced_prefix(logic family, int unsigned i, bit filler);
    if (family == FAM_V4) begin
      return {96'd0, 32'h0A00_0000 + 32'(2 * i + filler) * 32'h100 + (filler ? 32'h40 : 32'h0)};
    end
    return {16'h2001, 32'(2 * i + filler), filler ? 8'h40 : 8'h00, 72'd0};
  endfunction

  function automatic int unsigned spaced_len(logic family, bit filler);
    if (family == FAM_V4) return filler ? 26 : 24;
    return filler ? 58 : 56;
  endfunction

  function automatic hem_cmd_t spaced_cmd(hem_opcode_e opcode, logic family, int unsigned vrf,
                                          int unsigned i, bit filler);
    return gen.make_cmd(
        opcode,
        family,
        vrf,
        spaced_prefix(
            family, i, filler
        ),
        spaced_len(
            family, filler
        ),
        20'(i * 2 + filler + 1)
    );
  endfunction

  // GROWTH AND SHRINKAGE
  // Ascending inserts grow the tree to the planned height with both lanes
  // at full rate on the VRF, fillers in random order then fill nodes in the
  // middle, and deletes in random order take it back to empty. The tree is
  // checked after every command.
  task automatic grow_shrink(logic family, int unsigned vrf, int unsigned levels_wanted);
    tree_shape_t shape;
    string       name = family ? "IPv6" : "IPv4";

    check_tree(vrf, family, shape);
    gen.traffic_vrfs = '{vrf};
    traffic_on = 1'b1;

    // Three rounds: fillers everywhere and deletes in random order, then
    // fillers in the upper half and deletes from the bottom up, then a tree
    // grown from the top down, which leaves right-hand nodes one over their
    // minimum, and deletes from the top down. One side then has entries to
    // spare when the other runs short, at every level up to the root's
    // children.
    for (int round = 0; round < 3; round++) begin
      int unsigned count = 0;
      int unsigned order[$];
      hem_cmd_t    removals[$];
      int unsigned index[$];  // route number of each insert, in order

      while (shape.root_stage < 0 || shape.root_stage > int'(MAX_STAGES - levels_wanted)) begin
        index.push_back((round == 2) ? 3999 - count : count);
        tree_command(0, spaced_cmd(OP_INSERT, family, vrf, index[count], 1'b0), shape);
        count++;
        if (count > 4000) begin
          fail($sformatf("%s tree did not reach %0d levels in 4,000 inserts", name, levels_wanted));
          break;
        end
      end
      note($sformatf("%s tree of %0d levels after %0d inserts", name, levels_wanted, count));

      if (round == 0) internal_start_delete(family, vrf, index, shape);

      // A tree grown from the top down goes on growing at its left edge,
      // so that the root's first child has entries to spare
      if (round == 2) begin
        int unsigned extra = count / 2;
        for (int unsigned k = 0; k < extra; k++) begin
          index.push_back(3999 - count);
          tree_command(0, spaced_cmd(OP_INSERT, family, vrf, index[count], 1'b0), shape);
          count++;
        end
      end

      // Fillers, and second halves that share a boundary and so shift
      // which entry a split moves up
      foreach (index[i]) order.push_back(index[i]);
      order.shuffle();
      foreach (order[i]) begin
        bit fill = round == 0 || (round == 1 && order[i] >= count / 2);
        if (i % 2 == 0 && fill) begin
          tree_command(0, spaced_cmd(OP_INSERT, family, vrf, order[i], 1'b1), shape);
          removals.push_back(spaced_cmd(OP_DELETE, family, vrf, order[i], 1'b1));
        end
        if (i % 3 == 0 && fill) begin
          tree_command(0, half_cmd(OP_INSERT, family, vrf, order[i]), shape);
          removals.push_back(half_cmd(OP_DELETE, family, vrf, order[i]));
        end
        removals.push_back(spaced_cmd(OP_DELETE, family, vrf, order[i], 1'b0));
      end
      check_words($sformatf("with the %s tree grown", name));

      // Replace every next hop, in entries at every level
      foreach (index[i]) begin
        hem_cmd_t cmd = spaced_cmd(OP_INSERT, family, vrf, index[i], 1'b0);
        cmd.next_hop = cmd.next_hop ^ 20'hA5A5A;
        tree_command(0, cmd, shape);
      end

      if (round == 0) removals.shuffle();
      else if (round == 1) removals.sort() with (item.prefix);
      else removals.rsort() with (item.prefix);
      foreach (removals[i]) tree_command(0, removals[i], shape);

      // Fillers of the set-up
      begin
        route_key_t keys[$] = model.get_table(vrf, family).route_list;
        keys.shuffle();
        foreach (keys[i]) tree_command(0, delete_of(family, vrf, keys[i]), shape);
      end
      if (model.get_table(vrf, family).size() != 0) begin
        fail($sformatf("%s: %0d routes left after every route was deleted", name,
                       model.get_table(vrf, family).size()));
        break;
      end
      if (shape.root_stage >= 0)
        fail($sformatf("%s tree keeps a root after its last delete", name));
    end

    traffic_on = 1'b0;
    wait_lookups();
    event_report(family);
    expect_events(family, levels_wanted);
  endtask

  // Growth in either address order moves only boundaries up, so a start
  // entry of a route in the middle is pushed into the leaves' parent with
  // fillers and the route deleted there, while the tree is at its height.
  task automatic internal_start_delete(logic family, int unsigned vrf, ref int unsigned index[$],
                                       ref tree_shape_t shape);
    int unsigned middle = index.size() / 2;
    hem_cmd_t    cmd = spaced_cmd(OP_DELETE, family, vrf, index[middle], 1'b0);
    order_key_t  key = start_key(cmd);
    order_key_t  keep[$] = '{key, {key_addr(key) + block_size(family, int'(cmd.len)), CODE_W'(0)}};
    int          stage;
    bit          ok;
    push_up(vrf, family, key, keep, shape, ok);
    stage = entry_stage(vrf, family, key);
    if (!ok || stage < 0 || stage >= int'(LAST_STAGE)) begin
      fail($sformatf("%s: start entry %s not moved above the leaves", family ? "IPv6" : "IPv4",
                     key_text(family, key)));
      return;
    end
    note($sformatf("%s: start entry %s in stage %0d, route deleted", family ? "IPv6" : "IPv4",
                   key_text(family, key), stage));
    tree_command(0, cmd, shape);
    index.delete(middle);
  endtask

  // Second half of route i, ending where it ends.
  function automatic hem_cmd_t half_cmd(hem_opcode_e opcode, logic family, int unsigned vrf,
                                        int unsigned i);
    logic [KEY_W-1:0] prefix = spaced_prefix(family, i, 1'b0);
    int unsigned len = spaced_len(family, 1'b0) + 1;
    if (family == FAM_V4) prefix[31-spaced_len(family, 1'b0)] = 1'b1;
    else prefix[127-spaced_len(family, 1'b0)] = 1'b1;
    return gen.make_cmd(opcode, family, vrf, prefix, len, 20'(i * 2 + 20'h40000));
  endfunction

  task automatic test_tree_grow_shrink();
    tree_shape_t shape;
    start_test();
    tree_test_defaults();
    check_free_lists_full("after init");
    for (int f = 1; f >= 0; f--) grow_shrink(1'(f), 4 - f, (f != 0) ? 4 : 3);
    check_words("with both trees emptied");
    check_free_lists_full("after every route was deleted");

    // The emptied trees take routes again.
    for (int unsigned i = 0; i < 40; i++) begin
      check_tree(3, FAM_V6, shape);
      tree_command(0, spaced_cmd(OP_INSERT, FAM_V6, 3, 39 - i, 1'b0), shape);
      tree_command(0, spaced_cmd(OP_INSERT, FAM_V4, 4, 39 - i, 1'b0), shape);
    end
    sweep('{3, 4}, 16);
    check_words("after routes were inserted again");
  endtask

  // RANDOM TABLE
  // A random table per family is loaded through the rings with both lanes
  // at full rate and deletes mixed in, then deleted whole. Commands run one
  // at a time, so that each latency is its own. Structure and word accounts
  // are checked at a sampled rate, because a full walk costs thousands of
  // node reads.
  localparam int unsigned RANDOM_VRF = 5;
  localparam int unsigned RANDOM_PART = 1;
  bit taken_routes[2][route_key_t];  // routes ever inserted by the random test

  function automatic hem_cmd_t new_random_insert(logic family);
    forever begin
      int unsigned len = gen.random_len(family);
      addr_t       prefix = gen.random_address(family) & len_mask(len);
      route_key_t  key = {LEN_W'(len), prefix};
      if (taken_routes[family].exists(key)) continue;
      taken_routes[family][key] = 1'b1;
      return gen.make_cmd(
          OP_INSERT, family, RANDOM_VRF, to_key(family, prefix, '0), len, 20'($urandom)
      );
    end
  endfunction

  function automatic hem_cmd_t delete_of(logic family, int unsigned vrf, route_key_t key);
    return gen.make_cmd(OP_DELETE, family, vrf, to_key(family, key[127:0], '0),
                        int'(key[LEN_W+127:128]), 20'h0);
  endfunction

  task automatic run_alone(int unsigned p, hem_cmd_t cmd);
    submit(p, cmd);
    wait_stored(p);
  endtask

  task automatic checkpoint(int unsigned vrfs[$], string when);
    tree_shape_t shape;
    wait_commands(400000);
    foreach (vrfs[i]) for (int f = 0; f < 2; f++) check_tree(vrfs[i], 1'(f), shape);
    check_words(when);
    note($sformatf("trees and word accounts checked %s", when));
  endtask

  // Deletes every route of the table one at a time, in random order, and
  // returns how many are left. The last delete is followed by a checkpoint,
  // so that later word counts never take this table's words from before
  // its last deletes.
  task automatic delete_table(int unsigned p, int unsigned vrf, logic family,
                              int unsigned check_every, output int unsigned left);
    hem_ref_table t = model.get_table(vrf, family);
    route_key_t   keys[$] = t.route_list;
    keys.shuffle();
    foreach (keys[i]) begin
      run_alone(p, delete_of(family, vrf, keys[i]));
      if ((i + 1) % check_every == 0 || i == keys.size() - 1) begin
        checkpoint('{vrf}, $sformatf("after %0d %s deletes", i + 1, family ? "IPv6" : "IPv4"));
      end
    end
    left = t.size();
  endtask

  function automatic void expect_emptied(int unsigned left[2], string what);
    if (left[0] != 0 || left[1] != 0) begin
      fail($sformatf("routes left after %s: IPv4 %0d, IPv6 %0d", what, left[0], left[1]));
    end else begin
      pass();
    end
  endfunction

  task automatic test_tree_random();
    int unsigned prefixes = 32768;
    int unsigned check_every = 4096;
    int unsigned delete_pct = 10;
    int unsigned measured = 200;
    int unsigned worst;
    int unsigned left[2];
    int load_insert[$];
    int load_insert_engine[$];
    int load_delete[$];
    int load_delete_engine[$];

    void'($value$plusargs("PREFIXES=%d", prefixes));
    void'($value$plusargs("CHECK_EVERY=%d", check_every));
    void'($value$plusargs("MEASURED=%d", measured));
    start_test(8, 8);
    family_latency_clear();
    map_vrf(RANDOM_VRF, RANDOM_PART, 1'b1);
    for (int f = 0; f < 2; f++) taken_routes[f].delete();
    gen.traffic_vrfs = '{RANDOM_VRF};
    traffic_on = 1'b1;
    repeat (50) @(posedge clk);
    measure_start();

    // Load
    for (int unsigned i = 1; i <= prefixes; i++) begin
      for (int f = 0; f < 2; f++) begin
        hem_ref_table t = model.get_table(RANDOM_VRF, 1'(f));
        if (t.size() > 16 && $urandom_range(99) < delete_pct) begin
          run_alone(RANDOM_PART, delete_of(1'(f), RANDOM_VRF, t.pick()));
        end
        run_alone(RANDOM_PART, new_random_insert(1'(f)));
      end
      if (i % check_every == 0) checkpoint('{RANDOM_VRF}, $sformatf("after %0d inserts", i));
    end
    checkpoint('{RANDOM_VRF}, "with the table loaded");
    load_insert = insert_latency;
    load_insert_engine = insert_engine;
    load_delete = delete_latency;
    load_delete_engine = delete_engine;
    family_check($sformatf("while loading %0d prefixes per family", prefixes));
    family_latency($sformatf("while loading %0d prefixes per family", prefixes));
    for (int f = 0; f < 2; f++) begin
      hem_ref_table t = model.get_table(RANDOM_VRF, 1'(f));
      note($sformatf(
           "%s table loaded: %0d routes, %0d tree entries",
           (f != 0) ? "IPv6" : "IPv4",
           t.size(),
           t.tree_entries()
           ));
    end

    // Latency on the loaded table
    insert_latency.delete();
    insert_engine.delete();
    delete_latency.delete();
    delete_engine.delete();
    for (int unsigned i = 0; i < measured; i++) begin
      logic family = 1'(i % 2);
      hem_cmd_t cmd = new_random_insert(family);
      run_alone(RANDOM_PART, cmd);
      repeat ($urandom_range(20)) @(posedge clk);
      run_alone(RANDOM_PART, delete_of(family, RANDOM_VRF, {cmd.len, to_addr(family, cmd.prefix)}));
      repeat ($urandom_range(20)) @(posedge clk);
    end
    $display("LATENCY while loading %0d prefixes per family, one command at a time", prefixes);
    latency_figures(load_insert, load_insert_engine, load_delete, load_delete_engine);
    family_check("on the loaded table");
    family_latency("on the loaded table");
    $display("LATENCY on the loaded table, %0d inserts and deletes one at a time", measured);
    latency_figures(insert_latency, insert_engine, delete_latency, delete_engine);

    // Delete whole
    for (int f = 0; f < 2; f++) delete_table(RANDOM_PART, RANDOM_VRF, 1'(f), check_every, left[f]);
    checkpoint('{RANDOM_VRF}, "with the table deleted");
    worst = measure_stop("full rate while the table was loaded and deleted");
    lookup_targets("full rate while the table was loaded and deleted");
    traffic_on = 1'b0;
    wait_lookups();
    if (worst < 899) fail($sformatf("lane accept rate %0d per mille while commands ran", worst));
    expect_emptied(left, "the table was deleted");
    check_free_lists_full("after the table was deleted");
    occupancy_report($sformatf("random table of %0d prefixes per family", prefixes));
  endtask

  function automatic void latency_figures(int insert_bell[$], int insert_read[$],
                                          int delete_bell[$], int delete_read[$]);
    latency_report("insert, doorbell to completion", insert_bell, 100);
    latency_report("insert, command read to completion", insert_read, 100);
    latency_report("delete, doorbell to completion", delete_bell, 100);
    latency_report("delete, command read to completion", delete_read, 100);
    latency_check("insert, doorbell to completion", insert_bell);
    latency_check("insert, command read to completion", insert_read);
    latency_check("delete, doorbell to completion", delete_bell);
    latency_check("delete, command read to completion", delete_read);
  endfunction

  // The update target: a median of at most 100 cycles and a 99th
  // percentile of at most 600. A missed target, or no samples, fails.
  localparam int UPDATE_MEDIAN_TARGET = 100;
  localparam int UPDATE_TAIL_TARGET = 600;

  function automatic void latency_check(string what, int values[$]);
    int median = percentile(values, 50);
    int tail = percentile(values, 99);
    bit met = values.size() != 0 && median >= 0 && median <= UPDATE_MEDIAN_TARGET && tail >= 0 &&
        tail <= UPDATE_TAIL_TARGET;
    $display("TARGET %s: median %0d (at most %0d, %s), 99th percentile %0d (at most %0d, %s)",
             what, median, UPDATE_MEDIAN_TARGET, target_text(
             median >= 0 && median <= UPDATE_MEDIAN_TARGET), tail, UPDATE_TAIL_TARGET, target_text(
             tail >= 0 && tail <= UPDATE_TAIL_TARGET));
    if (!met) begin
      fail($sformatf("%s: %0d samples, median %0d and 99th percentile %0d cycles miss the target",
                     what, values.size(), median, tail));
    end else begin
      pass();
    end
  endfunction

  // Each family meets the target on its own as well, so that the fast
  // commands of one family cannot hide the slow ones of the other.
  function automatic void family_check(string when);
    for (int f = 0; f < 2; f++) begin
      string name = (f != 0) ? "IPv6" : "IPv4";
      latency_check($sformatf("%s insert %s, doorbell to completion", name, when),
                    insert_by_family[f]);
      latency_check($sformatf("%s delete %s, doorbell to completion", name, when),
                    delete_by_family[f]);
    end
  endfunction

  // MANY VRFS
  // Each VRF takes a few dozen routes per family in address order, which
  // leaves every node but the last of each level at minimum fill and puts a
  // root of each VRF in an upper stage. No insert may be refused.
  task automatic test_tree_many_vrfs();
    int unsigned vrf_count = VRFS;
    int unsigned per_vrf = 40;
    tree_shape_t shape;
    void'($value$plusargs("VRF_COUNT=%d", vrf_count));
    void'($value$plusargs("ROUTES_PER_VRF=%d", per_vrf));
    start_test(8, 8);
    tree_test_defaults();
    family_latency_clear();
    for (int v = 0; v < int'(vrf_count); v++) if (v % PARTS != 0) map_vrf(v, v % PARTS, 1'b1);
    gen.traffic_vrfs.delete();
    for (int v = 0; v < int'(vrf_count); v += 9) gen.traffic_vrfs.push_back(v);
    traffic_on = 1'b1;
    for (int unsigned i = 0; i < per_vrf; i++) begin
      for (int unsigned v = 0; v < vrf_count; v++) begin
        submit(v % PARTS, spaced_cmd(OP_INSERT, FAM_V4, v, i, 1'b0), 1'b0);
        submit(v % PARTS, spaced_cmd(OP_INSERT, FAM_V6, v, i, 1'b0), v % 8 == 7);
      end
      for (int p = 0; p < PARTS; p++) doorbell(p);
      keep_below_all(200);
      note($sformatf("%0d of %0d routes per family submitted to every VRF", i + 1, per_vrf));
    end
    wait_commands(400000);
    family_latency("while every VRF was loaded", 1'b1);
    traffic_on = 1'b0;
    wait_lookups();
    expect_status_count(ST_SUCCESS, 2 * vrf_count * per_vrf);
    for (int unsigned v = 0; v < vrf_count; v++) begin
      check_tree(v, FAM_V4, shape);
      check_tree(v, FAM_V6, shape);
    end
    check_words("with every VRF loaded");
    for (int v = 0; v < int'(vrf_count); v += 37) sweep('{v}, 4);
    class_report();
  endtask

  task automatic keep_below_all(int unsigned limit);
    int unsigned total;
    do begin
      total = 0;
      for (int p = 0; p < PARTS; p++) total += outstanding(p);
      if (total > limit) @(posedge clk);
    end while (total > limit);
  endtask

  task automatic class_report();
    for (int c = 0; c < 2 * MAX_STAGES; c++) begin
      int unsigned free_words;
      int unsigned deferred_words;
      int unsigned in_trees = 0;
      if (class_depth(c) == 0) continue;
      read_class(c, free_words, deferred_words);
      foreach (tree_words[t]) in_trees += tree_words[t][c].size();
      $display("CLASS %0d: depth %0d, in trees %0d, free %0d, deferred %0d", c, class_depth(c),
               in_trees, free_words, deferred_words);
    end
  endtask

  // CAPACITY
  // One VRF per family is filled in address order (+ORDER=descending for
  // the other direction) until an insert is refused, then emptied and
  // filled again in part. The entry count at the first refusal is printed
  // against the specification's per-VRF figure. That figure holds only
  // where node memory allows, so a refusal below it must be no space with a
  // class of the family nearly exhausted, while tree full must not come
  // below it.
  task automatic test_tree_capacity();
    string order = "ascending";
    int unsigned limit = 60000;
    int unsigned check_every = 4096;
    int unsigned vrf[2] = '{9, 10};
    int unsigned part[2] = '{1, 2};
    int unsigned routes[2] = '{0, 0};
    int unsigned left[2];
    bit refused[2] = '{1'b0, 1'b0};
    tree_shape_t shape;
    void'($value$plusargs("ORDER=%s", order));
    void'($value$plusargs("FILL_LIMIT=%d", limit));
    void'($value$plusargs("CHECK_EVERY=%d", check_every));
    start_test(8, 8);
    tree_test_defaults();
    family_latency_clear();
    model.refusal_allowed = 1'b1;
    for (int f = 0; f < 2; f++) map_vrf(vrf[f], part[f], 1'b1);
    gen.traffic_vrfs = '{vrf[0], vrf[1]};
    lane_gap_pct = '{80, 80};
    traffic_on = 1'b1;

    for (int unsigned i = 0; i < limit && !(refused[0] && refused[1]); i++) begin
      int unsigned index = (order == "descending") ? limit - 1 - i : i;
      for (int f = 0; f < 2; f++) begin
        if (refused[f]) continue;
        submit(part[f], spaced_cmd(OP_INSERT, 1'(f), vrf[f], index, 1'b0), i % 8 == 7);
      end
      if (i % 8 == 7) begin
        keep_below_all(64);
        for (int f = 0; f < 2; f++) begin
          int unsigned k = 0;
          foreach (model.refused_cmds[r]) if (model.refused_cmds[r].family == 1'(f)) k++;
          if (k != 0 && !refused[f]) begin
            refused[f] = 1'b1;
            wait_partition(part[f]);
            capacity_report(1'(f), vrf[f]);
          end
        end
      end
      if (i % 4096 == 4095) random_checkpoint_pair(vrf, $sformatf("after %0d inserts", i + 1));
    end
    for (int f = 0; f < 2; f++) doorbell(part[f]);
    wait_commands(400000);
    for (int f = 0; f < 2; f++) begin
      if (!refused[f]) begin
        fail($sformatf(
             "%s VRF took %0d inserts without a refusal", (f != 0) ? "IPv6" : "IPv4", limit));
      end
      routes[f] = model.get_table(vrf[f], 1'(f)).size();
    end
    random_checkpoint_pair(vrf, "with both trees full");
    family_latency($sformatf("filling %s in batches of eight", order), 1'b1);
    model.refusal_allowed = 1'b0;

    // Empty, then fill in part again
    for (int f = 0; f < 2; f++) delete_table(part[f], vrf[f], 1'(f), check_every, left[f]);
    random_checkpoint_pair(vrf, "with both trees emptied");
    family_latency($sformatf("emptying the full trees one at a time, %s", order));
    expect_emptied(left, "both full trees were emptied");
    check_free_lists_full("after both full trees were emptied");
    for (int unsigned i = 0; i < 200; i++) begin
      for (int f = 0; f < 2; f++) submit(part[f], spaced_cmd(OP_INSERT, 1'(f), vrf[f], i, 1'b0));
    end
    wait_commands(400000);
    random_checkpoint_pair(vrf, "after routes were inserted again");
    traffic_on = 1'b0;
    wait_lookups();
    sweep('{vrf[0], vrf[1]}, 8);
    $display("CAPACITY %s: IPv4 %0d routes, IPv6 %0d routes when filled", order, routes[0],
             routes[1]);
    occupancy_report($sformatf("capacity fill %s", order));
  endtask

  task automatic random_checkpoint_pair(int unsigned vrf[2], string when);
    tree_shape_t shape;
    wait_commands(400000);
    for (int f = 0; f < 2; f++) check_tree(vrf[f], 1'(f), shape);
    check_words(when);
    note($sformatf("trees and word accounts checked %s", when));
  endtask

  task automatic capacity_report(logic family, int unsigned vrf);
    hem_ref_table t = model.get_table(vrf, family);
    int unsigned figure = family ? V6_ENTRY_FIGURE : V4_ENTRY_FIGURE;
    int status = -1;
    int unsigned least = '1;
    foreach (model.refused_cmds[r]) begin
      if (model.refused_cmds[r].family == family && status < 0) status = model.refused_status[r];
    end
    for (int s = first_stage(CFG, family); s < MAX_STAGES; s++) begin
      int unsigned free_words;
      int unsigned deferred_words;
      read_class(class_of(family, s), free_words, deferred_words);
      if (free_words < least) least = free_words;
      $display("CAPACITY %s class %0d: depth %0d, free %0d", family ? "IPv6" : "IPv4", class_of(
               family, s), depth(CFG, family, s), free_words);
    end
    $display("CAPACITY %s: first refusal status %0d (%s) at %0d routes, %0d tree entries, %s %0d",
             family ? "IPv6" : "IPv4", status, status_name(status), t.size(), t.tree_entries(),
             "specification per-VRF figure", figure);
    if (status == ST_TREE_FULL && t.tree_entries() < figure) begin
      fail($sformatf(
           "tree full at %0d entries, below the specification's %0d", t.tree_entries(), figure));
    end else if (status == ST_NO_SPACE && least > RESERVE_WORDS + 2) begin
      fail($sformatf(
           "no space while every %s class has at least %0d free words",
           family ? "IPv6" : "IPv4",
           least
           ));
    end else begin
      pass();
    end
  endtask

  // DISPATCH
  initial
    forever begin
      wait (test_go == TREE_TEST_BASE + 1);
      test_tree_grow_shrink();
      test_go = 0;
    end

  initial
    forever begin
      wait (test_go == TREE_TEST_BASE + 2);
      test_tree_random();
      test_go = 0;
    end

  initial
    forever begin
      wait (test_go == TREE_TEST_BASE + 3);
      test_tree_many_vrfs();
      test_go = 0;
    end

  initial
    forever begin
      wait (test_go == TREE_TEST_BASE + 4);
      test_tree_capacity();
      test_go = 0;
    end

  `include "hem_top_tree_cases_tests.svh"
