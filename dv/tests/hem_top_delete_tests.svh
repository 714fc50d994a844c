  `include "hem_tb_delete.svh"

  // DELETE TESTS
  // Every delete of a present route must succeed, so status 9 fails these
  // tests. Each delete under test runs alone with both lanes at full rate,
  // half of the lookups on keys in and around its range, and is followed by
  // the tree check and the check of every entry's value. Trees are grown in
  // address order and the shape under test is then built with fillers
  // found in the testbench copy of the tree.
  localparam int unsigned DELETE_TEST_BASE = 3000;
  localparam int unsigned DELETE_VRF = 60;

  string delete_tests[$] = '{
      "delete_two_leaf",
      "delete_root_shrink",
      "delete_both_internal",
      "delete_move_up",
      "delete_boundary_far",
      "delete_boundary_off_path",
      "delete_shared_boundary",
      "delete_random"
  };

  int unsigned delete_cover[string];
  string       delete_wanted[$];

  function automatic string family_name(logic family);
    return family ? "IPv6" : "IPv4";
  endfunction

  function automatic void cover_hit(logic family, string what);
    string name = $sformatf("%s %s", family_name(family), what);
    if (delete_cover.exists(name)) delete_cover[name]++;
    else delete_cover[name] = 1;
  endfunction

  function automatic void want_cover(logic family, string what);
    delete_wanted.push_back($sformatf("%s %s", family_name(family), what));
  endfunction

  function automatic void cover_report();
    foreach (delete_cover[name]) $display("CASES %s: %0d", name, delete_cover[name]);
    foreach (delete_wanted[i]) begin
      expect_cover(delete_wanted[i], delete_cover.exists(delete_wanted[i]) ?
                   delete_cover[delete_wanted[i]] : 0);
    end
  endfunction

  int unsigned delete_vrf_next = DELETE_VRF;

  task automatic delete_start();
    start_test();
    tree_test_defaults();
    delete_cover.delete();
    delete_wanted.delete();
    delete_vrf_next = DELETE_VRF;
    trace_delete = $test$plusargs("TRACE_DELETE");
  endtask

  // Each case gets a VRF of its own with a tree grown in address order,
  // so that a case refused with status 9 leaves nothing behind for the
  // next. A tree of two levels grows on until its root holds three entries.
  task automatic fresh_tree(logic family, int unsigned levels, output int unsigned vrf,
                            ref tree_shape_t shape);
    vrf = delete_vrf_next++;
    gen.traffic_vrfs = '{vrf};
    traffic_on = 1'b1;
    grow_to(family, vrf, LAST_STAGE + 1 - levels, -1, 1'b0, shape);
    while (levels == 2 && shape.root_stage == int'(LAST_PARENT) &&
           shape.nodes[LAST_PARENT][0].count < 3) begin
      grow_step(family, vrf, shape);
    end
  endtask

  task automatic case_sweep(int unsigned vrf);
    traffic_on = 1'b0;
    quiet_sweep('{vrf}, 4);
  endtask

  // DELETE UNDER TEST
  task automatic shape_delete(int unsigned vrf, logic family, tree_addr_t start, int unsigned len,
                              ref tree_shape_t shape);
    bit was_on = traffic_on;
    addr_t first = tree_to_addr(family, start);
    hot_ranges.delete();
    hot_ranges.push_back('{vrf: vrf, family: family, prefix: first, len: len});
    if (len > 2) hot_ranges.push_back('{vrf: vrf, family: family, prefix: first, len: len - 2});
    traffic_on = 1'b0;
    walk_traffic_on = 1'b1;
    strict_command(route_cmd(OP_DELETE, family, vrf, start, len, 20'h0), shape);
    repeat (LATENCY + FRAME) @(posedge clk);
    walk_traffic_on = 1'b0;
    traffic_on = was_on;
    check_values(vrf, family);
  endtask

  function automatic string route_text(logic family, tree_addr_t start, int unsigned len);
    return $sformatf("%h/%0d", family ? start : 64'(start[31:0]), len);
  endfunction

  // Inserts the shortest route whose start entry and boundary fall in the
  // leaves on either side of a separator of the given stage, for which the
  // check accepts the two leaves. Returns the route.
  typedef enum int unsigned {
    SIDE_ANY,
    SIDE_FIRST_CHILD,      // the start entry's leaf is its parent's first child
    SIDE_NOT_FIRST_CHILD,  // and its left sibling is at the minimum
    SIDE_NOT_FIRST_ROOM,   // and its left sibling can take two entries
    SIDE_END_LAST_CHILD    // the boundary's leaf is its parent's last child
  } side_e;

  task automatic span_insert(logic family, int unsigned vrf, int unsigned stage, side_e side,
                             ref tree_shape_t shape, output bit done, output tree_addr_t start,
                             output int unsigned len);
    int unsigned minimum = min_entries(CFG, family);
    done = 1'b0;
    check_tree(vrf, family, shape);
    for (int n = 0; n < shape.ptrs[stage].size(); n++) begin
      hem_node_t node = mirror_node(0, family, stage, shape.ptrs[stage][n]);
      int unsigned order[$];
      for (int unsigned i = 0; i < int'(node.count); i++) order.push_back(i);
      order.shuffle();
      foreach (order[k]) begin
        int unsigned index = order[k];
        order_key_t  separator = entry_key(node, index);
        int unsigned left_ptr = edge_leaf(family, stage + 1, node.children[index], 1'b1);
        int unsigned right_ptr = edge_leaf(family, stage + 1, node.children[index+1], 1'b0);
        hem_node_t   left = leaf_node(family, left_ptr);
        hem_node_t   right = leaf_node(family, right_ptr);
        locate_t     at;
        if (int'(left.count) + 1 > int'(max_entries(CFG, family))) continue;
        if (int'(right.count) + 1 > int'(max_entries(CFG, family))) continue;
        locate(vrf, family, entry_key(left, 0), at);
        case (side)
          SIDE_FIRST_CHILD: if (at.child != 0) continue;
          SIDE_NOT_FIRST_CHILD: begin
            if (at.child <= 0) continue;
            if (leaf_count_of(family, sibling_ptr(at, 1'b0)) != int'(minimum)) continue;
          end
          SIDE_NOT_FIRST_ROOM: begin
            if (at.child <= 0) continue;
            if (leaf_count_of(family, sibling_ptr(at, 1'b0)) + 2 > int'(max_entries(CFG, family)))
              continue;
          end
          SIDE_END_LAST_CHILD: begin
            locate_t at_right;
            locate(vrf, family, entry_key(right, 0), at_right);
            if (leaf_takes_right(at_right)) continue;
          end
          default: ;
        endcase
        if (!span_route(vrf, family, separator, entry_key(left, 0), entry_key(right, right.count - 1),
                        start, len)) begin
          continue;
        end
        note($sformatf("vrf %0d %s: route %s over separator %s of stage %0d", vrf,
                       family_name(family), route_text(family, start, len),
                       key_text(family, separator), stage));
        strict_command(route_cmd(OP_INSERT, family, vrf, start, len, 20'(20'h50000 + len)), shape);
        done = last_ok();
        return;
      end
    end
  endtask

  // Leaves to look at after the delete, by a key each keeps, and their
  // counts, taken before the delete because its words are rebuilt.
  typedef struct {
    bit          valid;
    int unsigned merges;
    order_key_t  keys[$];
    int unsigned counts[$];
  } repair_t;

  typedef struct {
    order_key_t  key;
    int unsigned count;
  } leaf_goal_t;

  // TWO LEAVES
  typedef enum int unsigned {
    TL_NEITHER,
    TL_START_BORROW_LEFT,
    TL_START_BORROW_RIGHT,
    TL_START_MERGE,
    TL_END_BORROW_LEFT,
    TL_END_BORROW_RIGHT,
    TL_END_MERGE,
    TL_BOTH,
    TL_NONE
  } two_leaf_e;

  function automatic string two_leaf_name(two_leaf_e c);
    case (c)
      TL_NEITHER: return "two-leaf delete, neither leaf under its minimum";
      TL_START_BORROW_LEFT: return "two-leaf delete, start leaf borrows from the left";
      TL_START_BORROW_RIGHT: return "two-leaf delete, start leaf borrows from the right";
      TL_START_MERGE: return "two-leaf delete, start leaf merges";
      TL_END_BORROW_LEFT: return "two-leaf delete, boundary leaf borrows from the left";
      TL_END_BORROW_RIGHT: return "two-leaf delete, boundary leaf borrows from the right";
      TL_END_MERGE: return "two-leaf delete, boundary leaf merges";
      TL_BOTH: return "two-leaf delete, both leaves under their minimum";
      default: return "not a two-leaf delete";
    endcase
  endfunction

  function automatic two_leaf_e two_leaf_case(logic family, del_shape_t d);
    leaf_fate_e start_fate;
    leaf_fate_e end_fate;
    if (!d.has_boundary || d.at_start.stage != int'(LAST_STAGE) ||
        d.at_end.stage != int'(LAST_STAGE) || d.at_start.leaf == d.at_end.leaf ||
        d.end_count != 1) begin
      return TL_NONE;
    end
    start_fate = leaf_fate(family, d.at_start, d.start_loss, d.at_end.leaf, d.end_loss);
    end_fate = leaf_fate(family, d.at_end, d.end_loss, d.at_start.leaf, d.start_loss);
    if (start_fate == FATE_KEPT && end_fate == FATE_KEPT) return TL_NEITHER;
    if (start_fate != FATE_KEPT && end_fate != FATE_KEPT) return TL_BOTH;
    if (start_fate == FATE_BORROW_LEFT) return TL_START_BORROW_LEFT;
    if (start_fate == FATE_BORROW_RIGHT) return TL_START_BORROW_RIGHT;
    if (start_fate != FATE_KEPT) return TL_START_MERGE;
    if (end_fate == FATE_BORROW_LEFT) return TL_END_BORROW_LEFT;
    if (end_fate == FATE_BORROW_RIGHT) return TL_END_BORROW_RIGHT;
    return TL_END_MERGE;
  endfunction

  // Sets a leaf to the given count with fillers, or takes entries out.
  task automatic set_leaf(int unsigned vrf, logic family, order_key_t probe, int unsigned target,
                          order_key_t keep[$], ref tree_shape_t shape, output bit ok);
    ok = 1'b0;
    for (int round = 0; round < 8; round++) begin
      locate_t at;
      locate(vrf, family, probe, at);
      if (at.leaf < 0) return;
      if (int'(at.leaf_node.count) == int'(target)) begin
        ok = 1'b1;
        return;
      end
      if (int'(at.leaf_node.count) < int'(target)) raise_leaf(vrf, family, probe, target, keep, shape, ok);
      else trim_leaf(vrf, family, probe, keep, shape, ok);
      if (!ok) return;
    end
  endtask

  function automatic order_key_t first_key_of(logic family, int ptr);
    return entry_key(leaf_node(family, ptr), 0);
  endfunction

  // Builds one two-leaf case around a new spanning route and deletes it.
  task automatic two_leaf_case_run(logic family, int unsigned vrf, two_leaf_e want,
                                   bit cousins, ref tree_shape_t shape);
    int unsigned minimum = min_entries(CFG, family);
    int unsigned stage = cousins ? LAST_PARENT - 1 : LAST_PARENT;
    side_e       side = SIDE_ANY;
    bit          done;
    bit          ok = 1'b1;
    tree_addr_t  start;
    int unsigned len;
    del_shape_t  d;
    order_key_t  keep[$];
    leaf_goal_t  goals[$];
    two_leaf_e   seen;

    // A start leaf takes its right sibling unless it is the last child,
    // which it is only below a separator of a higher stage. A boundary leaf
    // that is the last child takes the start leaf on its left.
    case (want)
      TL_START_BORROW_LEFT: side = SIDE_NOT_FIRST_ROOM;
      TL_END_BORROW_LEFT: side = SIDE_END_LAST_CHILD;
      TL_END_MERGE: side = SIDE_END_LAST_CHILD;
      default: side = SIDE_ANY;
    endcase
    span_insert(family, vrf, stage, side, shape, done, start, len);
    if (!done) begin
      fail($sformatf("vrf %0d %s: no separator of stage %0d fits %s", vrf, family_name(family),
                     stage, two_leaf_name(want)));
      return;
    end
    delete_shape(vrf, family, start, len, d);
    keep = '{d.start_key, d.end_key};

    // Leaf counts for the case, set in order
    case (want)
      TL_NEITHER: begin
        goals.push_back('{d.start_key, minimum + 1});
        goals.push_back('{d.end_key, minimum + 1});
      end
      TL_START_BORROW_LEFT: begin
        goals.push_back('{first_key_of(family, sibling_ptr(d.at_start, 1'b0)), minimum + 2});
        goals.push_back('{d.end_key, minimum + 1});
        goals.push_back('{d.start_key, minimum});
      end
      TL_START_BORROW_RIGHT: begin
        if (sibling_ptr(d.at_start, 1'b1) == d.at_end.leaf) begin
          goals.push_back('{d.end_key, minimum + 2});
        end else begin
          goals.push_back('{first_key_of(family, sibling_ptr(d.at_start, 1'b1)), minimum + 2});
          goals.push_back('{d.end_key, minimum + 1});
        end
        goals.push_back('{d.start_key, minimum});
      end
      TL_START_MERGE: begin
        goals.push_back('{d.end_key, minimum + 1});
        goals.push_back('{d.start_key, minimum});
      end
      TL_END_BORROW_LEFT: begin
        if (sibling_ptr(d.at_end, 1'b0) == d.at_start.leaf) begin
          goals.push_back('{d.start_key, minimum + 2});
        end else begin
          goals.push_back('{first_key_of(family, sibling_ptr(d.at_end, 1'b0)), minimum + 2});
          goals.push_back('{d.start_key, minimum + 1});
        end
        goals.push_back('{d.end_key, minimum});
      end
      TL_END_BORROW_RIGHT: begin
        goals.push_back('{first_key_of(family, sibling_ptr(d.at_end, 1'b1)), minimum + 2});
        goals.push_back('{d.start_key, minimum + 1});
        goals.push_back('{d.end_key, minimum});
      end
      TL_END_MERGE: begin
        goals.push_back('{d.start_key, minimum + 1});
        goals.push_back('{d.end_key, minimum});
      end
      default: begin
        goals.push_back('{d.start_key, minimum});
        goals.push_back('{d.end_key, minimum});
      end
    endcase

    // One call site keeps the expanded test small in the C++ model
    foreach (goals[i]) begin
      if (ok) set_leaf(vrf, family, goals[i].key, goals[i].count, keep, shape, ok);
    end

    delete_shape(vrf, family, start, len, d);
    seen = two_leaf_case(family, d);
    note($sformatf("vrf %0d %s: %s: %s", vrf, family_name(family), two_leaf_name(want),
                   shape_text(family, d)));
    // A set-up that misses its case still deletes what it built, and the
    // cover points tell whether every case was reached
    if (!ok || seen != want) begin
      note($sformatf("vrf %0d %s: set-up for %s gave %s", vrf, family_name(family),
                     two_leaf_name(want), two_leaf_name(seen)));
      if (seen == TL_NONE) return;
    end
    begin
      tree_shape_t prior = shape;
      repair_t     repair;
      repair_predict(vrf, family, d, seen, repair);
      shape_delete(vrf, family, start, len, shape);
      if (!last_ok()) return;
      cover_hit(family, two_leaf_name(seen));
      if (d.at_start.parent != d.at_end.parent) cover_hit(family, "two-leaf delete over cousins");
      repair_check(vrf, family, repair, two_leaf_name(seen), prior, shape);
    end
  endtask

  // Leaf counts after a two-leaf delete with at most one leaf under its
  // minimum, from the specification's rule: a borrow shares the n entries
  // of the two leaves and their separator so that the left one keeps
  // floor((n - 1) / 2), and a merge makes one leaf of all n.
  function automatic order_key_t kept_entry(hem_node_t leaf, order_key_t gone[$]);
    for (int unsigned i = 0; i < int'(leaf.count); i++) begin
      if (!kept_key(entry_key(leaf, i), gone)) return entry_key(leaf, i);
    end
    return '0;
  endfunction

  function automatic void expect_leaf_count(int unsigned vrf, logic family, order_key_t key,
                                            int unsigned count, string what);
    locate_t at;
    locate(vrf, family, key, at);
    if (at.leaf < 0 || int'(at.leaf_node.count) != int'(count)) begin
      fail($sformatf("vrf %0d %s: %s: the leaf of %s holds %0d entries, the repair rule gives %0d",
                     vrf, family_name(family), what, key_text(family, key), at.leaf_node.count,
                     count));
    end else begin
      pass();
    end
  endfunction

  function automatic void repair_predict(int unsigned vrf, logic family, del_shape_t d,
                                         two_leaf_e seen, output repair_t repair);
    order_key_t  gone[$] = '{d.start_key, d.end_key};
    bit          start_side = seen inside {TL_START_BORROW_LEFT, TL_START_BORROW_RIGHT, TL_START_MERGE};
    locate_t     node = start_side ? d.at_start : d.at_end;
    int unsigned loss = start_side ? d.start_loss : d.end_loss;
    int          other = start_side ? d.at_end.leaf : d.at_start.leaf;
    bit          right = leaf_takes_right(node);
    int          sibling = sibling_ptr(node, right);
    hem_node_t   sibling_leaf;
    int unsigned n;
    int unsigned left_keeps;

    repair.valid = seen != TL_NONE;
    repair.merges = (seen inside {TL_START_MERGE, TL_END_MERGE}) ? 1 : 0;
    repair.keys.delete();
    repair.counts.delete();
    if (seen == TL_BOTH) begin
      repair_two_pass(vrf, family, d, repair);
      return;
    end
    if (!repair.valid) return;
    if (seen == TL_NEITHER) begin
      repair.keys = '{kept_entry(d.at_start.leaf_node, gone), kept_entry(d.at_end.leaf_node, gone)};
      repair.counts = '{int'(d.at_start.leaf_node.count) - d.start_loss,
                        int'(d.at_end.leaf_node.count) - d.end_loss};
      return;
    end
    // Two leaves that repair with each other follow the two passes
    if (sibling == other) begin
      repair_two_pass(vrf, family, d, repair);
      return;
    end
    sibling_leaf = leaf_node(family, sibling);
    n = int'(node.leaf_node.count) - loss + int'(sibling_leaf.count) + 1;
    left_keeps = (n - 1) / 2;
    if (repair.merges != 0) begin
      repair.keys = '{kept_entry(node.leaf_node, gone)};
      repair.counts = '{n};
    end else begin
      repair.keys = '{kept_entry(node.leaf_node, gone), kept_entry(sibling_leaf, gone)};
      repair.counts = '{right ? left_keeps : n - 1 - left_keeps,
                        right ? n - 1 - left_keeps : left_keeps};
    end
  endfunction

  // Middle entry that stays in a leaf through one borrow on either side.
  function automatic order_key_t middle_entry(hem_node_t leaf, order_key_t gone[$]);
    order_key_t kept[$];
    for (int unsigned i = 0; i < int'(leaf.count); i++) begin
      if (!kept_key(entry_key(leaf, i), gone)) kept.push_back(entry_key(leaf, i));
    end
    return (kept.size() == 0) ? '0 : kept[kept.size() / 2];
  endfunction

  // Two sibling leaves of one parent, the start entry's on the left: the
  // start pass takes one entry from the left leaf and repairs it, then the
  // boundary pass takes one from the leaf that holds the boundary and
  // repairs that. Neighbours outside the two are the left leaf's left
  // sibling and the right leaf's right sibling, when the parent has them.
  function automatic void repair_two_pass(int unsigned vrf, logic family, del_shape_t d,
                                          output repair_t repair);
    int unsigned minimum = min_entries(CFG, family);
    order_key_t  gone[$] = '{d.start_key, d.end_key};
    int          ptrs[4];
    int          counts[$];   // current leaves, left to right
    int          members[$];  // current leaf of each of the four, -1 when absent
    int          take[2];
    repair.valid = 1'b0;
    repair.merges = 0;
    repair.keys.delete();
    repair.counts.delete();
    if (d.at_start.parent < 0 || d.at_start.parent != d.at_end.parent) return;

    // A parent that could fall under its minimum after a merge may take a
    // leaf from its own sibling, which changes the neighbours
    if (mirror_root(0, vrf, family).stage != LAST_PARENT &&
        int'(d.at_start.parent_node.count) <= int'(minimum) + 1) begin
      return;
    end
    if (d.start_loss != 1 || d.end_loss != 1) return;
    ptrs = '{sibling_ptr(d.at_start, 1'b0), d.at_start.leaf, d.at_end.leaf,
             sibling_ptr(d.at_end, 1'b1)};
    for (int i = 0; i < 4; i++) begin
      if (ptrs[i] < 0) begin
        members.push_back(-1);
        continue;
      end
      members.push_back(counts.size());
      counts.push_back(leaf_count_of(family, ptrs[i]));
    end

    // The start pass, then the boundary pass
    take = '{1, 2};
    foreach (take[t]) begin
      int place = members[take[t]];
      int partner;
      int left;
      int total;
      counts[place]--;
      if (counts[place] >= int'(minimum)) continue;
      partner = (place + 1 < counts.size()) ? place + 1 : place - 1;
      if (partner < 0 || partner >= counts.size()) return;
      left = (partner < place) ? partner : place;
      total = counts[place] + counts[partner] + 1;
      if (counts[place] + counts[partner] >= int'(2 * minimum)) begin
        counts[left] = (total - 1) / 2;
        counts[left+1] = total - 1 - (total - 1) / 2;
      end else begin
        counts[left] = total;
        counts.delete(left + 1);
        foreach (members[m]) if (members[m] > left) members[m]--;
        repair.merges++;
      end
    end

    repair.valid = 1'b1;
    for (int i = 0; i < 4; i++) begin
      if (ptrs[i] < 0) continue;
      repair.keys.push_back(middle_entry(leaf_node(family, ptrs[i]), gone));
      repair.counts.push_back(counts[members[i]]);
    end
  endfunction

  function automatic void repair_check(int unsigned vrf, logic family, repair_t repair,
                                       string what, tree_shape_t prior, tree_shape_t after);
    if (!repair.valid) return;
    if (after.nodes[LAST_STAGE].size() != prior.nodes[LAST_STAGE].size() - repair.merges) begin
      fail($sformatf("vrf %0d %s: %s: %0d leaves before and %0d after", vrf, family_name(family),
                     what, prior.nodes[LAST_STAGE].size(), after.nodes[LAST_STAGE].size()));
    end else begin
      pass();
    end
    foreach (repair.keys[i]) expect_leaf_count(vrf, family, repair.keys[i], repair.counts[i], what);
    note($sformatf("vrf %0d %s: %s: %0d leaf counts and %0d merges as the repair rule gives", vrf,
                   family_name(family), what, repair.keys.size(), repair.merges));
  endfunction

  task automatic test_delete_two_leaf();
    delete_start();
    for (int f = 0; f < 2; f++) begin
      logic family = 1'(f);
      for (int c = 0; c <= int'(TL_NONE); c++) begin
        two_leaf_e   want = (c == int'(TL_NONE)) ? TL_BOTH : two_leaf_e'(c);
        bit          cousins = c == int'(TL_START_BORROW_LEFT) || c == int'(TL_END_BORROW_RIGHT) ||
            c == int'(TL_NONE);
        int unsigned vrf;
        tree_shape_t shape;
        fresh_tree(family, cousins ? 3 : 2, vrf, shape);
        two_leaf_case_run(family, vrf, want, cousins, shape);
        want_cover(family, two_leaf_name(want));
        case_sweep(vrf);
      end
      want_cover(family, "two-leaf delete over cousins");
    end
    check_words("after the two-leaf deletes");
    cover_report();
  endtask

  // ROOT SHRINK
  // A covering route is inserted first and routes inside it after, so that
  // its start entry stays in the first leaf and its boundary in the last.
  // Its delete then leaves the first leaf under its minimum next to a
  // sibling at its minimum, and the merges climb to an empty root.
  function automatic hem_cmd_t cover_all(hem_opcode_e opcode, logic family, int unsigned vrf);
    if (family == FAM_V6) return route_cmd(opcode, family, vrf, 64'h2001_0000_0000_0000, 16, 20'hC0DE6);
    return route_cmd(opcode, family, vrf, 64'h0A00_0000, 8, 20'hC0DE4);
  endfunction

  task automatic root_shrink(logic family, int unsigned vrf, int unsigned levels);
    tree_shape_t shape;
    tree_shape_t prior;
    hem_cmd_t    covering = cover_all(OP_INSERT, family, vrf);
    int unsigned count = 0;
    string       name = $sformatf("vrf %0d %s", vrf, family_name(family));

    check_tree(vrf, family, shape);
    strict_command(covering, shape);
    while (shape.root_stage < 0 || shape.root_stage > int'(LAST_STAGE + 1 - levels)) begin
      strict_command(spaced_cmd(OP_INSERT, family, vrf, count, 1'b0), shape);
      count++;
      if (count > 2000) begin
        fail($sformatf("%s: %0d levels not reached", name, levels));
        return;
      end
    end

    // The last split left its right leaf one over the minimum. Deleting
    // the last route inside merges that leaf, so that the right half of
    // the tree above it is at its minimum too.
    if (levels > 2) strict_command(spaced_cmd(OP_DELETE, family, vrf, count - 1, 1'b0), shape);
    for (int unsigned s = LAST_STAGE + 2 - levels; s <= LAST_STAGE; s++) begin
      if (shape.nodes[s].size() == 0 || shape.nodes[s][0].count != min_entries(CFG, family)) begin
        fail($sformatf("%s: first node of stage %0d holds %0d entries, not the minimum", name, s,
                       (shape.nodes[s].size() == 0) ? 0 : shape.nodes[s][0].count));
      end
    end
    note($sformatf("%s: %0d routes under the covering route, root in stage %0d with %0d entries",
                   name, count, shape.root_stage, shape.nodes[shape.root_stage][0].count));
    prior = shape;
    shape_delete(vrf, family, key_addr(start_key(covering)), int'(covering.len), shape);
    if (!last_ok()) return;
    if (shape.root_stage != prior.root_stage + 1) begin
      fail($sformatf("%s: root in stage %0d after the delete, from stage %0d", name,
                     shape.root_stage, prior.root_stage));
    end else begin
      pass();
      cover_hit(family, $sformatf("root shrink by a delete over %0d levels", levels));
    end
    quiet_sweep('{vrf}, 8);
  endtask

  task automatic test_delete_root_shrink();
    delete_start();
    gen.traffic_vrfs = '{DELETE_VRF, DELETE_VRF + 1, DELETE_VRF + 2, DELETE_VRF + 3};
    traffic_on = 1'b1;
    for (int f = 0; f < 2; f++) begin
      for (int unsigned levels = 2; levels <= 3; levels++) begin
        root_shrink(1'(f), DELETE_VRF + 2 * (levels - 2) + f, levels);
        want_cover(1'(f), $sformatf("root shrink by a delete over %0d levels", levels));
      end
    end
    traffic_on = 1'b0;
    check_words("after the root shrinks");
    cover_report();
  endtask

  // INTERNAL ENTRIES
  // A route with both entries in one leaf, away from the tree's edges.
  function automatic bit pair_route(int unsigned vrf, logic family, output tree_addr_t start,
                                    output int unsigned len);
    hem_ref_table t = model.get_table(vrf, family);
    route_key_t   routes[$] = t.route_list;
    routes.shuffle();
    foreach (routes[r]) begin
      del_shape_t d;
      if (!is_tree_route(family, route_length(routes[r]))) continue;
      delete_shape(vrf, family, route_start(family, routes[r]), route_length(routes[r]), d);
      if (!d.has_boundary || d.end_count != 1) continue;
      if (d.at_start.stage != int'(LAST_STAGE) || d.at_end.stage != int'(LAST_STAGE)) continue;
      if (d.at_start.leaf != d.at_end.leaf || d.at_start.parent < 0) continue;
      if (!d.at_start.has_low || !d.at_start.has_high) continue;
      start = d.start;
      len   = d.len;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic pushed_route(logic family, int unsigned vrf, bit cousins, bit push_start,
                              bit push_end, ref tree_shape_t shape, output bit ok,
                              output tree_addr_t start, output int unsigned len);
    del_shape_t d;
    order_key_t keep[$];
    ok = 1'b0;
    if (cousins) begin
      span_insert(family, vrf, LAST_PARENT - 1, SIDE_ANY, shape, ok, start, len);
    end else begin
      ok = pair_route(vrf, family, start, len);
    end
    if (!ok) begin
      fail($sformatf("vrf %0d %s: no route to push up", vrf, family_name(family)));
      return;
    end
    delete_shape(vrf, family, start, len, d);
    keep = '{d.start_key, d.end_key};
    if (push_start) push_up(vrf, family, d.start_key, keep, shape, ok);
    if (ok && push_end) push_up(vrf, family, d.end_key, keep, shape, ok);
  endtask

  task automatic both_internal(logic family, int unsigned vrf, bit cousins, ref tree_shape_t shape);
    bit          ok;
    tree_addr_t  start;
    int unsigned len;
    del_shape_t  d;
    pushed_route(family, vrf, cousins, 1'b1, 1'b1, shape, ok, start, len);
    if (!ok) return;
    delete_shape(vrf, family, start, len, d);
    note($sformatf("vrf %0d %s: both entries internal: %s", vrf, family_name(family),
                   shape_text(family, d)));
    if (!d.start_internal || !d.end_internal) begin
      note($sformatf("vrf %0d %s: set-up for a delete with both entries internal missed", vrf,
                     family_name(family)));
      return;
    end
    shape_delete(vrf, family, start, len, shape);
    if (!last_ok()) return;
    if (d.at_start.node_ptr == d.at_end.node_ptr && d.at_start.stage == d.at_end.stage) begin
      cover_hit(family, "delete with both entries in one internal node");
    end else begin
      cover_hit(family, "delete with both entries in two internal nodes");
    end
  endtask

  task automatic test_delete_both_internal();
    delete_start();
    for (int f = 0; f < 2; f++) begin
      logic family = 1'(f);
      for (int round = 0; round < 4; round++) begin
        bit          cousins = round % 2 == 1;
        int unsigned vrf;
        tree_shape_t shape;
        fresh_tree(family, cousins ? 3 : 2, vrf, shape);
        both_internal(family, vrf, cousins, shape);
        case_sweep(vrf);
      end
      want_cover(family, "delete with both entries in one internal node");
      want_cover(family, "delete with both entries in two internal nodes");
    end
    check_words("after the deletes of internal entries");
    cover_report();
  endtask

  // MOVE UP
  // An internal start entry is replaced by its successor, and a lone
  // internal boundary by its predecessor, each taken from a leaf at its
  // minimum. A leaf left with no entry needs a minimum of one entry, which
  // only the proof size has, so the closest case here is an IPv6 leaf of
  // three entries that gives up two.
  task automatic move_up_start(logic family, int unsigned vrf, ref tree_shape_t shape);
    bit          ok;
    tree_addr_t  start;
    int unsigned len;
    del_shape_t  d;
    order_key_t  keep[$];
    pushed_route(family, vrf, 1'b0, 1'b1, 1'b0, shape, ok, start, len);
    if (!ok) return;
    delete_shape(vrf, family, start, len, d);
    keep = '{d.start_key, d.end_key};
    set_leaf(vrf, family, first_key_of(family, d.at_start.leaf), min_entries(CFG, family), keep,
             shape, ok);
    delete_shape(vrf, family, start, len, d);
    note($sformatf("vrf %0d %s: internal start entry, successor's leaf at the minimum: %s", vrf,
                   family_name(family), shape_text(family, d)));
    if (!ok || !d.start_internal || d.end_internal ||
        int'(d.at_start.leaf_node.count) != int'(min_entries(CFG, family))) begin
      note($sformatf("vrf %0d %s: set-up for a successor taken from a leaf at its minimum missed",
                     vrf, family_name(family)));
      return;
    end
    shape_delete(vrf, family, start, len, shape);
    if (last_ok()) cover_hit(family, "internal start entry replaced from a leaf at its minimum");
  endtask

  task automatic move_up_end(logic family, int unsigned vrf, ref tree_shape_t shape);
    bit          ok;
    tree_addr_t  start;
    int unsigned len;
    del_shape_t  d;
    order_key_t  keep[$];
    pushed_route(family, vrf, 1'b0, 1'b0, 1'b1, shape, ok, start, len);
    if (!ok) return;
    delete_shape(vrf, family, start, len, d);
    keep = '{d.start_key, d.end_key};
    set_leaf(vrf, family, d.start_key, min_entries(CFG, family), keep, shape, ok);
    delete_shape(vrf, family, start, len, d);
    note($sformatf("vrf %0d %s: lone internal boundary, predecessor's leaf at the minimum: %s", vrf,
                   family_name(family), shape_text(family, d)));
    if (!ok || d.start_internal || !d.end_internal || d.end_count != 1 || !d.pred_in_leaf ||
        int'(d.at_start.leaf_node.count) != int'(min_entries(CFG, family))) begin
      note($sformatf(
           "vrf %0d %s: set-up for a predecessor taken from a leaf at its minimum missed",
           vrf,
           family_name(
               family
           )
           ));
      return;
    end
    shape_delete(vrf, family, start, len, shape);
    if (!last_ok()) return;
    cover_hit(family, "lone internal boundary replaced from a leaf at its minimum");
    if (min_entries(CFG, family) == 3) cover_hit(family, "leaf left with one entry");
  endtask

  task automatic test_delete_move_up();
    delete_start();
    for (int f = 0; f < 2; f++) begin
      logic family = 1'(f);
      for (int round = 0; round < 4; round++) begin
        int unsigned vrf;
        tree_shape_t shape;
        fresh_tree(family, 2, vrf, shape);
        if (round % 2 == 0) move_up_start(family, vrf, shape);
        else move_up_end(family, vrf, shape);
        case_sweep(vrf);
      end
      want_cover(family, "internal start entry replaced from a leaf at its minimum");
      want_cover(family, "lone internal boundary replaced from a leaf at its minimum");
    end
    want_cover(FAM_V6, "leaf left with one entry");
    check_words("after the deletes that move entries up");
    cover_report();
  endtask

  // LONE INTERNAL BOUNDARY, PREDECESSOR IN ANOTHER LEAF
  // A route over a separator has its boundary pushed into the parent from
  // the leaf right of the separator, so its predecessor stays in that leaf.
  task automatic boundary_far(logic family, int unsigned vrf, bit cousins, bit start_under,
                              ref tree_shape_t shape);
    bit          ok;
    tree_addr_t  start;
    int unsigned len;
    del_shape_t  d;
    order_key_t  keep[$];
    int unsigned minimum = min_entries(CFG, family);
    string       what;
    string       path;
    string       fate;
    span_insert(family, vrf, cousins ? LAST_PARENT - 1 : LAST_PARENT, SIDE_ANY, shape, ok, start,
                len);
    if (!ok) begin
      fail($sformatf("vrf %0d %s: no separator for a far boundary", vrf, family_name(family)));
      return;
    end
    delete_shape(vrf, family, start, len, d);
    keep = '{d.start_key, d.end_key};
    push_up(vrf, family, d.end_key, keep, shape, ok);
    if (ok) set_leaf(vrf, family, d.start_key, start_under ? minimum : minimum + 2, keep, shape, ok);
    delete_shape(vrf, family, start, len, d);
    note($sformatf("vrf %0d %s: lone internal boundary with its predecessor in another leaf: %s",
                   vrf, family_name(family), shape_text(family, d)));
    if (!ok || d.start_internal || !d.end_internal || d.end_count != 1 || d.pred_in_leaf) begin
      note($sformatf("vrf %0d %s: set-up for a far predecessor missed", vrf, family_name(family)));
      return;
    end
    shape_delete(vrf, family, start, len, shape);
    if (!last_ok()) return;
    // Literals of a ternary are packed and padded to the longer one, so
    // they go through string variables before they name a cover point
    path = d.end_on_path ? "on" : "off";
    fate = leaf_under(family, d.at_start, d.start_loss) ? "start leaf under" : "start leaf kept";
    what = $sformatf("lone internal boundary %s the start path, predecessor in another leaf, %s",
                     path, fate);
    cover_hit(family, what);
  endtask

  task automatic test_delete_boundary_far();
    delete_start();
    for (int f = 0; f < 2; f++) begin
      logic family = 1'(f);
      for (int round = 0; round < 4; round++) begin
        int unsigned vrf;
        tree_shape_t shape;
        fresh_tree(family, 2, vrf, shape);
        boundary_far(family, vrf, 1'b0, round % 2 == 1, shape);
        case_sweep(vrf);
      end
      want_cover(family, {"lone internal boundary on the start path, predecessor in another leaf, ",
                          "start leaf kept"});
      want_cover(family, {"lone internal boundary on the start path, predecessor in another leaf, ",
                          "start leaf under"});
    end
    check_words("after the deletes of far boundaries");
    cover_report();
  endtask

  // INTERNAL BOUNDARY OFF THE START PATH
  // A route over a separator of the stage above the leaves' parents has its
  // boundary pushed into the parent on the other side, and its start
  // entry's leaf is brought to its minimum. The boundary ends the route
  // alone, or a host route below it shares it.
  task automatic off_path(logic family, int unsigned vrf, bit shared, ref tree_shape_t shape);
    bit          ok;
    tree_addr_t  start;
    int unsigned len;
    del_shape_t  d;
    order_key_t  keep[$];
    tree_addr_t  host;
    string       what;
    string       sharing;
    span_insert(family, vrf, LAST_PARENT - 1, SIDE_ANY, shape, ok, start, len);
    if (!ok) begin
      fail($sformatf("vrf %0d %s: no separator above the leaves' parents", vrf,
                     family_name(family)));
      return;
    end
    delete_shape(vrf, family, start, len, d);
    keep = '{d.start_key, d.end_key};
    push_up(vrf, family, d.end_key, keep, shape, ok);
    host = key_addr(d.end_key) - 1;
    if (ok && shared) begin
      strict_command(route_cmd(OP_INSERT, family, vrf, host, tree_bits(family), 20'h0B0B), shape);
      ok = last_ok();
    end
    if (ok) set_leaf(vrf, family, d.start_key, min_entries(CFG, family), keep, shape, ok);
    delete_shape(vrf, family, start, len, d);
    note($sformatf("vrf %0d %s: internal boundary off the start path: %s", vrf,
                   family_name(family), shape_text(family, d)));
    if (!ok || d.start_internal || !d.end_internal || d.end_on_path ||
        !leaf_under(family, d.at_start, d.start_loss) || (d.end_count > 1) != shared) begin
      note($sformatf("vrf %0d %s: set-up for a boundary off the start path missed", vrf,
                     family_name(family)));
      return;
    end
    shape_delete(vrf, family, start, len, shape);
    if (!last_ok()) return;
    sharing = shared ? "shared" : "lone";
    what = $sformatf("internal boundary off the start path, %s, start leaf under", sharing);
    cover_hit(family, what);
    if (shared) shape_delete(vrf, family, host, tree_bits(family), shape);
  endtask

  task automatic test_delete_boundary_off_path();
    delete_start();
    for (int f = 0; f < 2; f++) begin
      logic family = 1'(f);
      for (int round = 0; round < 4; round++) begin
        int unsigned vrf;
        tree_shape_t shape;
        fresh_tree(family, 3, vrf, shape);
        off_path(family, vrf, round % 2 == 1, shape);
        case_sweep(vrf);
      end
      want_cover(family, "internal boundary off the start path, lone, start leaf under");
      want_cover(family, "internal boundary off the start path, shared, start leaf under");
    end
    check_words("after the deletes of boundaries off the start path");
    cover_report();
  endtask

  // SHARED BOUNDARY
  // A host route at the last address of a route ends where it ends. One of
  // the two is deleted, then the other, with the boundary in a leaf, in
  // a leaf apart from the longer route's start entry, and in an internal
  // node.
  typedef enum int unsigned {
    SB_LEAF,
    SB_TWO_LEAF,
    SB_INTERNAL
  } shared_e;

  function automatic string shared_name(shared_e where);
    case (where)
      SB_LEAF: return "in the start entry's leaf";
      SB_TWO_LEAF: return "in another leaf";
      default: return "in an internal node";
    endcase
  endfunction

  task automatic shared_boundary(logic family, int unsigned vrf, shared_e where, bit host_first,
                                 ref tree_shape_t shape);
    bit          ok;
    tree_addr_t  start;
    int unsigned len;
    tree_addr_t  host;
    del_shape_t  d;
    del_shape_t  host_shape;
    order_key_t  keep[$];
    string       order = host_first ? "host route first" : "longer route first";
    if (where == SB_TWO_LEAF) span_insert(family, vrf, LAST_PARENT, SIDE_ANY, shape, ok, start, len);
    else pushed_route(family, vrf, 1'b0, 1'b0, where == SB_INTERNAL, shape, ok, start, len);
    if (!ok) return;
    delete_shape(vrf, family, start, len, d);
    host = key_addr(d.end_key) - 1;
    strict_command(route_cmd(OP_INSERT, family, vrf, host, tree_bits(family), 20'h5B5B), shape);
    if (!last_ok()) return;
    keep = '{d.start_key, d.end_key, {host, CODE_W'(tree_bits(family))}};
    if (where == SB_TWO_LEAF) set_leaf(vrf, family, d.start_key, min_entries(CFG, family), keep,
                                       shape, ok);
    delete_shape(vrf, family, start, len, d);
    delete_shape(vrf, family, host, tree_bits(family), host_shape);
    note($sformatf("vrf %0d %s: shared boundary %s, %s: %s", vrf, family_name(family),
                   shared_name(where), order, shape_text(family, d)));
    if (!ok || d.end_count != 2 || d.start_internal ||
        d.end_internal != (where == SB_INTERNAL) ||
        (where == SB_TWO_LEAF && d.at_start.leaf == d.at_end.leaf) ||
        (where == SB_LEAF && d.at_start.leaf != d.at_end.leaf)) begin
      note($sformatf("vrf %0d %s: set-up for a shared boundary %s missed", vrf,
                     family_name(family), shared_name(where)));
      return;
    end
    if (host_first) begin
      shape_delete(vrf, family, host, tree_bits(family), shape);
      if (last_ok()) shape_delete(vrf, family, start, len, shape);
    end else begin
      shape_delete(vrf, family, start, len, shape);
      if (last_ok()) shape_delete(vrf, family, host, tree_bits(family), shape);
    end
    if (last_ok()) cover_hit(family, $sformatf("shared boundary %s, %s", shared_name(where), order));
  endtask

  task automatic test_delete_shared_boundary();
    delete_start();
    for (int f = 0; f < 2; f++) begin
      logic family = 1'(f);
      for (int w = 0; w < 3; w++) begin
        for (int order = 0; order < 2; order++) begin
          int unsigned vrf;
          tree_shape_t shape;
          string       first = (order == 1) ? "host route first" : "longer route first";
          fresh_tree(family, 2, vrf, shape);
          shared_boundary(family, vrf, shared_e'(w), order == 1, shape);
          want_cover(family, $sformatf("shared boundary %s, %s", shared_name(shared_e'(w)), first));
          case_sweep(vrf);
        end
      end
    end
    check_words("after the deletes of shared boundaries");
    cover_report();
  endtask

  // RANDOM DELETE-HEAVY RUN
  // Clusters of nested, adjacent and end-sharing routes in two VRFs and
  // both families, inserted in random order, deleted in random order, then
  // inserted and deleted again. The tree is checked after every command and
  // the free lists must be back at their init counts after each emptying.
  route_key_t random_routes[int][$];  // by table id

  function automatic void add_random_route(int unsigned vrf, logic family, tree_addr_t start,
                                           int unsigned len);
    int         id = model.table_id(vrf, family);
    route_key_t key = {LEN_W'(len), tree_to_addr(family, start) & len_mask(len)};
    route_key_t held[$];
    if (random_routes.exists(id)) held = random_routes[id];
    foreach (held[i]) if (held[i] == key) return;
    random_routes[id].push_back(key);
  endfunction

  // One cluster: a covering route, routes nested in it down to a few
  // levels, adjacent pairs and routes sharing an end or a start.
  function automatic void random_cluster(int unsigned vrf, logic family, tree_addr_t base,
                                         int unsigned base_len);
    int unsigned bits = tree_bits(family);
    add_random_route(vrf, family, base, base_len);
    for (int k = 0; k < 6; k++) begin
      int unsigned len = base_len + $urandom_range(1, 8);
      tree_addr_t  size;
      tree_addr_t  start;
      if (len > bits) len = bits;
      size  = block_size(family, len);
      start = base + (tree_addr_t'($urandom_range(0, (1 << (len - base_len)) - 1)) * size);
      add_random_route(vrf, family, start, len);
      case ($urandom_range(3))
        0: if (start + size < base + block_size(family, base_len))
             add_random_route(vrf, family, start + size, len);
        1: if (len < bits) add_random_route(vrf, family, start + size / 2, len + 1);
        2: if (len < bits) add_random_route(vrf, family, start, len + 1);
        default: add_random_route(vrf, family, start + size - 1, bits);
      endcase
    end
  endfunction

  function automatic hem_cmd_t random_route_cmd(hem_opcode_e opcode, int unsigned vrf,
                                                logic family, route_key_t key);
    return gen.make_cmd(opcode, family, vrf, to_key(family, key[127:0], '0), int'(key[LEN_W+127:128]),
                        20'($urandom));
  endfunction

  tree_shape_t random_shapes[int];  // by table id, so that events compare one tree

  task automatic random_pass(int unsigned vrfs[2], hem_opcode_e opcode);
    hem_cmd_t cmds[$];
    foreach (vrfs[v]) begin
      for (int f = 0; f < 2; f++) begin
        route_key_t held[$] = random_routes[model.table_id(vrfs[v], 1'(f))];
        foreach (held[i]) cmds.push_back(random_route_cmd(opcode, vrfs[v], 1'(f), held[i]));
      end
    end
    cmds.shuffle();
    foreach (cmds[i]) begin
      int          id = model.table_id(cmds[i].vrf, cmds[i].family);
      tree_shape_t shape;
      if (!random_shapes.exists(id)) check_tree(cmds[i].vrf, cmds[i].family, random_shapes[id]);
      shape = random_shapes[id];
      if (opcode == OP_DELETE) begin
        shape_delete(cmds[i].vrf, cmds[i].family, key_addr(start_key(cmds[i])), int'(cmds[i].len),
                     shape);
      end else begin
        strict_command(cmds[i], shape);
      end
      random_shapes[id] = shape;
    end
  endtask

  task automatic test_delete_random();
    int unsigned vrfs[2] = '{DELETE_VRF, DELETE_VRF + 7};
    int unsigned clusters = 8;
    tree_shape_t shape;
    void'($value$plusargs("CLUSTERS=%d", clusters));
    delete_start();
    random_routes.delete();
    random_shapes.delete();
    check_free_lists_full("after init");
    foreach (vrfs[v]) begin
      for (int unsigned c = 0; c < clusters; c++) begin
        random_cluster(vrfs[v], FAM_V4, 64'(32'h0A00_0000 + 32'(c) * 32'h0004_0000 +
                                          32'($urandom_range(3)) * 32'h0001_0000), 16);
        random_cluster(vrfs[v], FAM_V6, {16'h2001, 16'(c), 32'h0}, 32);
      end
      // Adjacent covering routes and the top of the address space
      random_cluster(vrfs[v], FAM_V4, 64'hFF00_0000, 8);
      random_cluster(vrfs[v], FAM_V6, 64'hFFFF_0000_0000_0000, 16);
    end
    foreach (vrfs[v]) begin
      for (int f = 0; f < 2; f++) begin
        note($sformatf("vrf %0d %s: %0d routes", vrfs[v], family_name(1'(f)),
                       random_routes[model.table_id(vrfs[v], 1'(f))].size()));
      end
    end
    gen.traffic_vrfs = '{vrfs[0], vrfs[1]};
    traffic_on = 1'b1;
    for (int round = 0; round < 2; round++) begin
      random_pass(vrfs, OP_INSERT);
      foreach (vrfs[v]) for (int f = 0; f < 2; f++) check_table(vrfs[v], 1'(f));
      check_words($sformatf("with the random table loaded, round %0d", round));
      traffic_on = 1'b0;
      quiet_sweep('{vrfs[0], vrfs[1]}, 16);
      traffic_on = 1'b1;
      random_pass(vrfs, OP_DELETE);
      foreach (vrfs[v]) begin
        if (!model.vrf_empty(vrfs[v])) begin
          fail($sformatf("vrf %0d keeps routes after every delete", vrfs[v]));
        end
        for (int f = 0; f < 2; f++) begin
          check_tree(vrfs[v], 1'(f), shape);
          if (shape.root_stage >= 0) begin
            fail($sformatf("vrf %0d %s keeps a root after its last delete", vrfs[v],
                           family_name(1'(f))));
          end
        end
      end
      check_free_lists_full($sformatf("after every route was deleted, round %0d", round));
    end
    traffic_on = 1'b0;
    event_report(FAM_V4);
    event_report(FAM_V6);
    for (int f = 0; f < 2; f++) begin
      int unsigned merges = 0;
      int unsigned borrows = 0;
      for (int s = 0; s < MAX_STAGES; s++) begin
        merges += ev_merge[f][s];
        borrows += ev_borrow_left[f][s] + ev_borrow_right[f][s];
      end
      expect_cover($sformatf("%s random deletes with a merge", family_name(1'(f))), merges);
      expect_cover($sformatf("%s random deletes with a borrow", family_name(1'(f))), borrows);
      expect_cover($sformatf("%s random root shrink", family_name(1'(f))), ev_root_shrink[f]);
    end
  endtask

  // DISPATCH
  initial
    forever begin
      wait (test_go == DELETE_TEST_BASE + 1);
      test_delete_two_leaf();
      test_go = 0;
    end

  initial
    forever begin
      wait (test_go == DELETE_TEST_BASE + 2);
      test_delete_root_shrink();
      test_go = 0;
    end

  initial
    forever begin
      wait (test_go == DELETE_TEST_BASE + 3);
      test_delete_both_internal();
      test_go = 0;
    end

  initial
    forever begin
      wait (test_go == DELETE_TEST_BASE + 4);
      test_delete_move_up();
      test_go = 0;
    end

  initial
    forever begin
      wait (test_go == DELETE_TEST_BASE + 5);
      test_delete_boundary_far();
      test_go = 0;
    end

  initial
    forever begin
      wait (test_go == DELETE_TEST_BASE + 6);
      test_delete_boundary_off_path();
      test_go = 0;
    end

  initial
    forever begin
      wait (test_go == DELETE_TEST_BASE + 7);
      test_delete_shared_boundary();
      test_go = 0;
    end

  initial
    forever begin
      wait (test_go == DELETE_TEST_BASE + 8);
      test_delete_random();
      test_go = 0;
    end
