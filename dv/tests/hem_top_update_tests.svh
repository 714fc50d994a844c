  // SIBLING PROBES, REPLICA ERRORS ON A REPAIR AND THE MAP RULE
  localparam int unsigned UPDATE_TEST_BASE = 8000;
  localparam int unsigned SIBLING_VRF = 80;
  localparam int unsigned REPLICA_VRF = 90;
  localparam int unsigned MAP_PARTIAL_VRF = 110;
  localparam int unsigned REPAIR_TRIES = 24;

  string update_tests[$] = '{"delete_sibling", "ecc_sibling_replica", "map_partial"};

  // Dispatch number of a test of this list, 0 when it is not one
  function automatic int unsigned update_number(string name);
    foreach (update_tests[i]) if (update_tests[i] == name) return UPDATE_TEST_BASE + i + 1;
    return 0;
  endfunction

  // LEAF REPAIRS
  // A route R of two addresses sits between two entries of a leaf that is
  // its parent's first child, whose only sibling is then the right one, or
  // its parent's last child, whose only sibling is the left one. The leaf
  // is held one over its minimum, so that deleting R (one pass, no walk)
  // leaves it one under. The sibling is held at the minimum for a merge and
  // two over it for a borrow.
  typedef enum int unsigned {
    REPAIR_BORROW_RIGHT,
    REPAIR_BORROW_LEFT,
    REPAIR_MERGE_RIGHT,
    REPAIR_MERGE_LEFT
  } repair_kind_e;

  typedef struct {
    bit          ok;
    tree_addr_t  start;
    int unsigned len;
    int          leaf;
    int          sibling;
  } repair_case_t;

  int unsigned repairs_made[2][4];  // deletes under test, by family and kind
  int          repair_latency[2][2][$];  // doorbell to completion, by family, borrow or merge
  int unsigned two_leaf_refusals[2];  // two-leaf inserts refused whole at a cap

  function automatic string repair_name(repair_kind_e kind);
    case (kind)
      REPAIR_BORROW_RIGHT: return "borrow from the right sibling (first child)";
      REPAIR_BORROW_LEFT: return "borrow from the left sibling (last child)";
      REPAIR_MERGE_RIGHT: return "merge with the right sibling (first child)";
      default: return "merge with the left sibling (last child)";
    endcase
  endfunction

  function automatic bit repair_right(repair_kind_e kind);
    return kind == REPAIR_BORROW_RIGHT || kind == REPAIR_MERGE_RIGHT;
  endfunction

  function automatic bit repair_merge(repair_kind_e kind);
    return kind == REPAIR_MERGE_RIGHT || kind == REPAIR_MERGE_LEFT;
  endfunction

  // Whether the route's leaf has the shape of the case.
  function automatic bit repair_ready(int unsigned vrf, logic family, repair_kind_e kind,
                                      tree_addr_t start, int unsigned len, output int leaf,
                                      output int sibling);
    int unsigned minimum = min_entries(CFG, family);
    bit          right = repair_right(kind);
    locate_t     at;
    locate_t     at_end;
    locate(vrf, family, {start, CODE_W'(len)}, at);
    locate(vrf, family, {start + block_size(family, len), CODE_W'(0)}, at_end);
    leaf = at.leaf;
    sibling = sibling_ptr(at, right);
    if (at.stage != int'(LAST_STAGE) || at_end.stage != int'(LAST_STAGE)) return 1'b0;
    if (at_end.leaf != at.leaf || at.parent < 0) return 1'b0;
    if (int'(at.leaf_node.count) != int'(minimum) + 1) return 1'b0;
    if (right ? at.child != 0 : at.child != int'(at.parent_node.count)) return 1'b0;
    if (sibling < 0) return 1'b0;
    return leaf_count_of(family, sibling) == int'(repair_merge(kind) ? minimum : minimum + 2);
  endfunction

  // Sets the count of the leaf that a key is searched into with four steps
  // that each change it by a known amount: a filler pair (+2), a host route
  // below a boundary of the leaf (+1), the delete of a route whose boundary
  // other routes share (-1) and the delete of a route with both entries in
  // the leaf (-2). No step touches a kept key.
  task automatic adjust_leaf(int unsigned vrf, logic family, order_key_t probe, int unsigned target,
                             order_key_t keep[$], ref tree_shape_t shape, output bit ok);
    ok = 1'b0;
    for (int round = 0; round < 16; round++) begin
      hem_ref_table t = model.get_table(vrf, family);
      route_key_t   routes[$] = t.route_list;
      locate_t      at;
      tree_addr_t   start;
      int unsigned  len;
      int           single = -1;
      int           pair = -1;
      int           spanning = -1;
      locate_t      other;
      int           n;
      locate(vrf, family, probe, at);
      if (at.leaf < 0) return;
      n = int'(at.leaf_node.count);
      if (n == int'(target)) begin
        ok = 1'b1;
        return;
      end
      routes.shuffle();
      foreach (routes[r]) begin
        del_shape_t d;
        if (!is_tree_route(family, route_length(routes[r]))) continue;
        delete_shape(vrf, family, route_start(family, routes[r]), route_length(routes[r]), d);
        if (kept_key(d.start_key, keep) || kept_key(d.end_key, keep)) continue;
        if (d.at_start.stage != int'(LAST_STAGE) || d.at_start.leaf != at.leaf) continue;
        if (!d.has_boundary) continue;
        if (d.end_count > 1 && single < 0) single = r;
        if (d.end_count == 1 && d.at_end.stage == int'(LAST_STAGE) && d.at_end.leaf == at.leaf &&
            pair < 0) begin
          pair = r;
        end

        // A route that ends in the next leaf takes one entry from each
        if (d.end_count == 1 && d.at_end.stage == int'(LAST_STAGE) && d.at_end.leaf != at.leaf &&
            d.at_end.leaf >= 0 && spanning < 0) begin
          spanning = r;
          other = d.at_end;
        end
      end
      if (n < int'(target)) begin
        if (int'(target) - n >= 2 && n + 2 <= int'(max_entries(CFG, family)) &&
            pair_filler(vrf, family, at, 0, n, 1'b0, start, len)) begin
          filler_insert(vrf, family, start, len, shape);
        end else if (host_filler(vrf, family, at, 0, n, keep, start, len)) begin
          filler_insert(vrf, family, start, len, shape);
        end else if (single >= 0) begin
          strict_command(delete_of(family, vrf, routes[single]), shape);
        end else begin
          return;
        end
      end else begin
        if (n - int'(target) >= 2 && pair >= 0) begin
          strict_command(delete_of(family, vrf, routes[pair]), shape);
        end else if (single >= 0) begin
          strict_command(delete_of(family, vrf, routes[single]), shape);
        end else if (spanning >= 0 &&
                     int'(other.leaf_node.count) > int'(min_entries(CFG, family))) begin
          strict_command(delete_of(family, vrf, routes[spanning]), shape);
        end else if (spanning >= 0 &&
                     int'(other.leaf_node.count) + 2 <= int'(max_entries(CFG, family)) &&
                     pair_filler(vrf, family, other, 0, int'(other.leaf_node.count), 1'b0, start,
                                 len)) begin
          filler_insert(vrf, family, start, len, shape);
        end else if (n + 1 <= int'(max_entries(CFG, family)) &&
                     host_filler(vrf, family, at, 0, n, keep, start, len)) begin
          filler_insert(vrf, family, start, len, shape);
        end else begin
          return;
        end
      end
      if (!last_ok()) return;
    end
  endtask

  task automatic repair_setup(logic family, int unsigned vrf, repair_kind_e kind,
                              ref tree_shape_t shape, output repair_case_t rc);
    int unsigned minimum = min_entries(CFG, family);
    bit          right = repair_right(kind);
    rc.ok = 1'b0;
    for (int attempt = 0; attempt < REPAIR_TRIES; attempt++) begin
      hem_node_t   parent;
      locate_t     at;
      int unsigned n;
      int unsigned index;
      int          leaf_ptr;
      int          sibling = -1;
      bit          ok;
      order_key_t  keep[$];
      check_tree(vrf, family, shape);
      if (shape.ptrs[LAST_PARENT].size() == 0) return;
      index  = $urandom_range(shape.ptrs[LAST_PARENT].size() - 1);
      parent = mirror_node(0, family, LAST_PARENT, shape.ptrs[LAST_PARENT][index]);
      if (parent.count == 0) continue;
      leaf_ptr = int'(parent.children[right ? 0 : int'(parent.count)]);
      locate(vrf, family, first_key_of(family, leaf_ptr), at);
      if (at.leaf != leaf_ptr) continue;
      if (int'(at.leaf_node.count) + 2 > int'(max_entries(CFG, family))) begin
        adjust_leaf(vrf, family, first_key_of(family, leaf_ptr), minimum, keep, shape, ok);
        if (!ok) continue;
        locate(vrf, family, first_key_of(family, leaf_ptr), at);
      end
      n = int'(at.leaf_node.count);
      if (n < 2 || n + 2 > max_entries(CFG, family)) continue;
      if (!pair_filler(vrf, family, at, 1, int'(n) - 1, 1'($urandom_range(1)), rc.start, rc.len)) begin
        continue;
      end
      strict_command(route_cmd(OP_INSERT, family, vrf, rc.start, rc.len, 20'(20'h7C000 + rc.len)),
                     shape);
      if (!last_ok()) return;
      keep = '{{rc.start, CODE_W'(rc.len)}, {rc.start + block_size(family, rc.len), CODE_W'(0)}};
      adjust_leaf(vrf, family, keep[0], minimum + 1, keep, shape, ok);
      if (ok) begin
        locate(vrf, family, keep[0], at);
        sibling = sibling_ptr(at, right);
        ok = sibling >= 0;
      end
      if (ok) begin
        adjust_leaf(vrf, family, first_key_of(family, sibling),
                    repair_merge(kind) ? minimum : minimum + 2, keep, shape, ok);
      end
      if (ok && repair_ready(vrf, family, kind, rc.start, rc.len, rc.leaf, rc.sibling)) begin
        rc.ok = 1'b1;
        return;
      end
      locate(vrf, family, {rc.start, CODE_W'(rc.len)}, at);
      note($sformatf("vrf %0d %s: set-up for a %s missed at parent %0d (%s, leaf %0d of %0d entries, child %0d of %0d, sibling %0d of %0d), trying again",
                     vrf, family_name(family), repair_name(kind), index, ok ? "counts set" :
                     "counts not set", at.leaf, at.leaf_node.count, at.child, at.parent_node.count,
                     sibling, leaf_count_of(family, sibling)));
    end
  endtask

  // Runs the delete of R with both lanes on R, the leaf and the sibling,
  // and checks from the tree copy that the repair was the planned one.
  task automatic repair_delete(logic family, int unsigned vrf, repair_kind_e kind,
                               repair_case_t rc, ref tree_shape_t shape);
    int f = int'(family);
    int unsigned borrows_right = ev_borrow_right[f][LAST_STAGE];
    int unsigned borrows_left = ev_borrow_left[f][LAST_STAGE];
    int unsigned merges = ev_merge[f][LAST_STAGE];
    int unsigned leaves = shape.nodes[LAST_STAGE].size();
    bit          seen;
    bit          was_on = traffic_on;

    hot_ranges.delete();
    hot_ranges.push_back('{vrf: vrf, family: family, prefix: tree_to_addr(family, rc.start),
                           len: rc.len});
    hot_leaf(vrf, family, leaf_node(family, rc.leaf));
    hot_leaf(vrf, family, leaf_node(family, rc.sibling));
    note($sformatf("vrf %0d %s: delete %s, leaf %0d of %0d entries, sibling %0d of %0d: %s", vrf,
                   family_name(family), route_text(family, rc.start, rc.len), rc.leaf,
                   leaf_count_of(family, rc.leaf), rc.sibling, leaf_count_of(family, rc.sibling),
                   repair_name(kind)));
    walk_traffic_on = 1'b1;
    traffic_on = 1'b0;
    strict_command(route_cmd(OP_DELETE, family, vrf, rc.start, rc.len, 20'h0), shape);
    repeat (LATENCY + FRAME) @(posedge clk);
    walk_traffic_on = 1'b0;
    traffic_on = was_on;
    if (!last_ok()) return;
    repair_latency[f][repair_merge(kind)].push_back(cpl_latency[CASE_PART][$]);

    case (kind)
      REPAIR_BORROW_RIGHT: seen = ev_borrow_right[f][LAST_STAGE] != borrows_right;
      REPAIR_BORROW_LEFT: seen = ev_borrow_left[f][LAST_STAGE] != borrows_left;
      default: seen = ev_merge[f][LAST_STAGE] != merges;
    endcase
    if (!seen || shape.nodes[LAST_STAGE].size() != leaves - (repair_merge(kind) ? 1 : 0)) begin
      fail($sformatf("vrf %0d %s: the delete of %s was planned as a %s; leaves %0d before and %0d after",
                     vrf, family_name(family), route_text(family, rc.start, rc.len),
                     repair_name(kind), leaves, shape.nodes[LAST_STAGE].size()));
    end else begin
      pass();
      repairs_made[f][kind]++;
    end
    check_values(vrf, family);
  endtask

  task automatic repair_case(logic family, int unsigned vrf, repair_kind_e kind,
                             ref tree_shape_t shape);
    repair_case_t rc;
    repair_setup(family, vrf, kind, shape, rc);
    if (!rc.ok) begin
      fail($sformatf("vrf %0d %s: no leaf could be set up for a %s", vrf, family_name(family),
                     repair_name(kind)));
      return;
    end
    repair_delete(family, vrf, kind, rc, shape);
  endtask

  // COVERING ROUTES
  // The shortest route that holds two neighbouring entries of a node above
  // the leaves, so that its insert and its delete walk over more than one
  // leaf.
  task automatic covering_insert(logic family, int unsigned vrf, ref tree_shape_t shape,
                                 ref route_key_t covering[$]);
    int stages[$];
    check_tree(vrf, family, shape);
    for (int s = shape.root_stage; s <= int'(LAST_PARENT); s++) stages.push_back(s);
    stages.shuffle();
    foreach (stages[i]) begin
      int unsigned s = stages[i];
      for (int n = 0; n < shape.ptrs[s].size(); n++) begin
        hem_node_t   node = mirror_node(0, family, s, shape.ptrs[s][n]);
        int unsigned index;
        tree_addr_t  low;
        tree_addr_t  high;
        if (node.count < 2) continue;
        index = $urandom_range(int'(node.count) - 2);
        low   = node.entries[index].addr;
        high  = node.entries[index+1].addr;
        for (int unsigned l = tree_bits(family); l >= 2; l--) begin
          tree_addr_t size = block_size(family, l);
          tree_addr_t first = low & ~(size - 1);
          if (first + (size - 1) < high) continue;
          if (!has_end(family, first, l) || route_known(vrf, family, first, l)) break;
          hot_ranges.delete();
          hot_ranges.push_back('{vrf: vrf, family: family, prefix: tree_to_addr(family, first),
                                 len: l});
          note($sformatf("vrf %0d %s: covering insert %s over stage %0d", vrf, family_name(family),
                         route_text(family, first, l), s));
          walk_traffic_on = 1'b1;
          strict_command(route_cmd(OP_INSERT, family, vrf, first, l, 20'(20'h7D000 + l)), shape);
          repeat (LATENCY + FRAME) @(posedge clk);
          walk_traffic_on = 1'b0;
          if (last_ok()) covering.push_back({LEN_W'(l), tree_to_addr(family, first)});
          check_values(vrf, family);
          return;
        end
      end
    end
    fail($sformatf("vrf %0d %s: no covering route found", vrf, family_name(family)));
  endtask

  task automatic covering_delete(logic family, int unsigned vrf, ref tree_shape_t shape,
                                 ref route_key_t covering[$]);
    route_key_t  key;
    tree_addr_t  start;
    int unsigned len;
    // A covering route may have gone already as a step of a leaf set-up
    while (covering.size() != 0 &&
           !model.route_exists(vrf, family, covering[0][127:0], route_length(covering[0]))) begin
      void'(covering.pop_front());
    end
    if (covering.size() == 0) return;
    key   = covering.pop_front();
    start = route_start(family, key);
    len   = route_length(key);
    hot_ranges.delete();
    hot_ranges.push_back('{vrf: vrf, family: family, prefix: key[127:0], len: len});
    note($sformatf("vrf %0d %s: covering delete %s", vrf, family_name(family),
                   route_text(family, start, len)));
    walk_traffic_on = 1'b1;
    strict_command(route_cmd(OP_DELETE, family, vrf, start, len, 20'h0), shape);
    repeat (LATENCY + FRAME) @(posedge clk);
    walk_traffic_on = 1'b0;
    check_values(vrf, family);
  endtask

  // TWO-LEAF INSERT UNDER A PARENT ONE SHORT OF FULL
  // The rightmost parent of the leaves grows to one short of full, and a
  // route over one of its separators then splits both leaves, so the parent
  // splits in the same command (the root, in a tree of two levels).
  task automatic full_parent_insert(logic family, int unsigned vrf, ref tree_shape_t shape);
    int unsigned full = max_entries(CFG, family);
    tree_shape_t prior;
    tree_addr_t  start;
    int unsigned len;
    bit          done;
    for (int step = 0; step < 400; step++) begin
      if (shape.nodes[LAST_PARENT].size() != 0 &&
          shape.nodes[LAST_PARENT][$].count == full - 1) begin
        break;
      end
      grow_step(family, vrf, shape);
    end
    if (shape.nodes[LAST_PARENT].size() == 0 || shape.nodes[LAST_PARENT][$].count != full - 1) begin
      fail($sformatf("vrf %0d %s: the rightmost parent never held %0d entries", vrf,
                     family_name(family), full - 1));
      return;
    end
    walk_traffic_on = 1'b0;

    // A route over a separator whose start entry and boundary are both new,
    // so that each of the two leaves gains an entry
    begin
      hem_node_t   node = mirror_node(0, family, LAST_PARENT, shape.ptrs[LAST_PARENT][$]);
      int unsigned order[$];
      for (int unsigned i = 0; i < int'(node.count); i++) order.push_back(i);
      order.shuffle();
      done = 1'b0;
      foreach (order[k]) begin
        hem_node_t left = leaf_node(family, node.children[order[k]]);
        hem_node_t right = leaf_node(family, node.children[order[k]+1]);
        search_t   at_start;
        search_t   at_end;
        order_key_t keep[$];
        bit        ok;
        if (order[k] >= int'(node.count)) continue;
        node  = mirror_node(0, family, LAST_PARENT, shape.ptrs[LAST_PARENT][$]);
        left  = leaf_node(family, node.children[order[k]]);
        right = leaf_node(family, node.children[order[k]+1]);
        if (!span_route(vrf, family, entry_key(node, order[k]), entry_key(left, 0),
                        entry_key(right, right.count - 1), start, len)) begin
          continue;
        end
        keep = '{{start, CODE_W'(len)}, {start + block_size(family, len), CODE_W'(0)}};
        adjust_leaf(vrf, family, {start, CODE_W'(len)}, full, keep, shape, ok);
        if (ok) begin
          adjust_leaf(vrf, family, {start + block_size(family, len), CODE_W'(0)}, full, keep, shape,
                      ok);
        end
        search_tree(vrf, family, {start, CODE_W'(len)}, at_start);
        search_tree(vrf, family, {start + block_size(family, len), CODE_W'(0)}, at_end);
        if (at_start.leaf < 0 || at_end.leaf < 0 || at_start.leaf == at_end.leaf ||
            at_start.found_stage >= 0 || at_end.found_stage >= 0 ||
            at_start.leaf_count != int'(full) || at_end.leaf_count != int'(full) ||
            shape.nodes[LAST_PARENT][$].count != full - 1 || !ok) begin
          note($sformatf("vrf %0d %s: two-leaf insert %s over separator %0d missed its set-up",
                         vrf, family_name(family), route_text(family, start, len), order[k]));
          if (shape.nodes[LAST_PARENT][$].count != full - 1) break;
          continue;
        end
        done = 1'b1;
        break;
      end
    end
    if (!done) begin
      fail($sformatf("vrf %0d %s: no two-leaf insert could be set up under a parent of %0d entries",
                     vrf, family_name(family), full - 1));
      return;
    end
    note($sformatf("vrf %0d %s: two-leaf insert %s, both leaves full, parent of %0d entries", vrf,
                   family_name(family), route_text(family, start, len), full - 1));

    // Refused whole with the partition's cap one word short, first of the
    // leaves (two new ones) and then of the parents (one new one)
    for (int c = 0; c < 2; c++) begin
      int unsigned class_id = class_of(family, (c == 0) ? LAST_STAGE : LAST_PARENT);
      int unsigned used;
      int unsigned cap;
      tree_shape_t after;
      hem_cmd_t    cmd = route_cmd(OP_INSERT, family, vrf, start, len, 20'(20'h7E200 + len));
      string       what = $sformatf("vrf %0d %s: two-leaf insert %s at the cap of class %0d", vrf,
                                    family_name(family), route_text(family, start, len),
                                    class_id);
      acct_read(CASE_PART, class_id, REG_ACCOUNT_USED, used);
      acct_read(CASE_PART, class_id, REG_ACCOUNT_CAP, cap);
      acct_write(CASE_PART, class_id, REG_ACCOUNT_CAP, used + ((c == 0) ? 1 : 0), 1'b0);
      expect_status(cmd, ST_CAP_EXCEEDED);
      submit(CASE_PART, cmd);
      wait_stored(CASE_PART);
      expect_used(CASE_PART, class_id, used, what);
      check_tree(vrf, family, after);
      if (after.entries != shape.entries ||
          after.nodes[LAST_STAGE].size() != shape.nodes[LAST_STAGE].size() ||
          after.nodes[LAST_PARENT].size() != shape.nodes[LAST_PARENT].size()) begin
        fail($sformatf("%s: the tree changed (%0d entries, %0d before)", what, after.entries,
                       shape.entries));
      end else begin
        pass();
        two_leaf_refusals[family]++;
      end
      check_values(vrf, family);
      acct_write(CASE_PART, class_id, REG_ACCOUNT_CAP, cap, 1'b0);
    end

    prior = shape;
    strict_command(route_cmd(OP_INSERT, family, vrf, start, len, 20'(20'h7E100 + len)), shape);
    if (!last_ok()) return;
    if (shape.nodes[LAST_STAGE].size() != prior.nodes[LAST_STAGE].size() + 2) begin
      fail($sformatf("vrf %0d %s: %0d leaves before and %0d after a two-leaf insert into two full leaves",
                     vrf, family_name(family), prior.nodes[LAST_STAGE].size(),
                     shape.nodes[LAST_STAGE].size()));
    end else begin
      pass();
    end
    if (shape.nodes[LAST_PARENT].size() != prior.nodes[LAST_PARENT].size() + 1) begin
      fail($sformatf("vrf %0d %s: %0d parents of leaves before and %0d after a two-leaf insert under a parent of %0d entries",
                     vrf, family_name(family), prior.nodes[LAST_PARENT].size(),
                     shape.nodes[LAST_PARENT].size(), full - 1));
    end else begin
      pass();
    end
    check_values(vrf, family);
  endtask

  task automatic phase_checks(logic family, int unsigned vrf, string phase);
    tree_shape_t shape;
    check_tree(vrf, family, shape);
    if (shape.valid) check_values(vrf, family);
    check_words($sformatf("%s, vrf %0d %s", phase, vrf, family_name(family)));
    quiet_sweep('{vrf}, 8);
  endtask

  // DELETES THAT BORROW AND MERGE
  task automatic sibling_family(logic family, int unsigned vrf);
    tree_shape_t shape;
    route_key_t  covering[$];
    string       name = family_name(family);

    gen.traffic_vrfs = '{vrf};
    traffic_on = 1'b1;
    grow_to(family, vrf, LAST_PARENT, -1, 1'b0, shape);
    while (shape.root_stage == int'(LAST_PARENT) && shape.nodes[LAST_PARENT][0].count < 4) begin
      grow_step(family, vrf, shape);
    end

    // Two levels
    repair_case(family, vrf, REPAIR_BORROW_RIGHT, shape);
    covering_insert(family, vrf, shape, covering);
    repair_case(family, vrf, REPAIR_BORROW_LEFT, shape);
    repair_case(family, vrf, REPAIR_MERGE_RIGHT, shape);
    covering_delete(family, vrf, shape, covering);
    repair_case(family, vrf, REPAIR_MERGE_LEFT, shape);
    phase_checks(family, vrf, "two levels");

    // The root one short of full splits under a two-leaf insert
    traffic_on = 1'b1;
    full_parent_insert(family, vrf, shape);
    if (shape.root_stage != int'(LAST_PARENT) - 1) begin
      fail($sformatf("vrf %0d %s: root in stage %0d after the root split, expected %0d", vrf, name,
                     shape.root_stage, LAST_PARENT - 1));
      return;
    end
    phase_checks(family, vrf, "root split by a two-leaf insert");

    // Three levels
    traffic_on = 1'b1;
    repair_case(family, vrf, REPAIR_MERGE_LEFT, shape);
    covering_insert(family, vrf, shape, covering);
    repair_case(family, vrf, REPAIR_BORROW_RIGHT, shape);
    full_parent_insert(family, vrf, shape);
    repair_case(family, vrf, REPAIR_MERGE_RIGHT, shape);
    covering_insert(family, vrf, shape, covering);
    repair_case(family, vrf, REPAIR_BORROW_LEFT, shape);
    covering_delete(family, vrf, shape, covering);
    repair_case(family, vrf, REPAIR_MERGE_RIGHT, shape);
    covering_delete(family, vrf, shape, covering);
    repair_case(family, vrf, REPAIR_BORROW_RIGHT, shape);
    repair_case(family, vrf, REPAIR_BORROW_LEFT, shape);
    phase_checks(family, vrf, "three levels");
    traffic_on = 1'b0;
  endtask

  // Completion writes are held back on the address and data channels at
  // random, so that lookups are accepted between a completion's beat on the
  // port and its store in host memory.
  task automatic test_delete_sibling();
    start_test();
    tree_test_defaults();
    u_mem.aw_ready_pct = 40;
    u_mem.w_ready_pct = 60;
    foreach (repairs_made[f, k]) repairs_made[f][k] = 0;
    foreach (repair_latency[f, m]) repair_latency[f][m].delete();
    two_leaf_refusals = '{0, 0};
    sibling_family(FAM_V4, SIBLING_VRF);
    sibling_family(FAM_V6, SIBLING_VRF + 1);
    traffic_on = 1'b0;
    wait_lookups();
    occupancy_report("after the sibling deletes");
    for (int f = 0; f < 2; f++) begin
      logic family = 1'(f);
      event_report(family);
      $display("DELETES %s, planned and seen in the tree copy: borrow right %0d, borrow left %0d, merge %0d (right %0d, left %0d)",
               family_name(family), repairs_made[f][REPAIR_BORROW_RIGHT],
               repairs_made[f][REPAIR_BORROW_LEFT],
               repairs_made[f][REPAIR_MERGE_RIGHT] + repairs_made[f][REPAIR_MERGE_LEFT],
               repairs_made[f][REPAIR_MERGE_RIGHT], repairs_made[f][REPAIR_MERGE_LEFT]);
      $display("DELETES %s, every leaf repair of the test in the tree copy: borrow right %0d, borrow left %0d, merge %0d",
               family_name(family), ev_borrow_right[f][LAST_STAGE],
               ev_borrow_left[f][LAST_STAGE], ev_merge[f][LAST_STAGE]);
      latency_report($sformatf("%s deletes under test that borrow, doorbell to completion",
                               family_name(family)), repair_latency[f][0]);
      latency_report($sformatf("%s deletes under test that merge, doorbell to completion",
                               family_name(family)), repair_latency[f][1]);
      expect_cover($sformatf("%s delete borrowing from the right sibling", family_name(family)),
                   repairs_made[f][REPAIR_BORROW_RIGHT]);
      expect_cover($sformatf("%s delete borrowing from the left sibling", family_name(family)),
                   repairs_made[f][REPAIR_BORROW_LEFT]);
      expect_cover($sformatf("%s two-leaf insert refused whole at a cap", family_name(family)),
                   two_leaf_refusals[f]);
      expect_cover($sformatf("%s delete merging", family_name(family)),
                   repairs_made[f][REPAIR_MERGE_RIGHT] + repairs_made[f][REPAIR_MERGE_LEFT]);
    end
    $display("lookups judged with a completion on the port before its write was stored: %0d",
             port_decided);
  endtask

  // ONE REPLICA OF THE SIBLING OR PARENT BAD
  // A delete that merges at the leaf reads the sibling and the parent. One
  // of the two holds two flips in the replica of one lane only, so the
  // delete takes the word from the other and completes as success. Lookups
  // on that lane whose search reads the word answer error, the other lane
  // answers normally, and the count and log hold the lookups' errors only.
  task automatic replica_case(logic family, int unsigned lane, bit parent_word, int unsigned vrf);
    int unsigned     full = max_entries(CFG, family);
    repair_kind_e    kind = parent_word ? REPAIR_MERGE_LEFT : REPAIR_MERGE_RIGHT;
    string           what = $sformatf("vrf %0d %s: merge with flips in the %s, %s", vrf,
                                      family_name(family), parent_word ? "parent" : "sibling",
                                      lanes_name(lane));
    tree_shape_t     shape;
    tree_shape_t     prior;
    repair_case_t    rc;
    locate_t         at;
    tree_addr_t      filler_start;
    int unsigned     filler_len;
    int unsigned     stage;
    int unsigned     ptr;
    int unsigned     hits_before;
    int unsigned     faulted;
    longint unsigned errors_before;
    logic     [31:0] status;
    logic     [31:0] logged;
    logic     [31:0] count;
    hem_cmd_t        cmd;
    bit              ok = 1'b0;

    note($sformatf("=== %s", what));
    gen.traffic_vrfs = '{vrf};
    grow_to(family, vrf, LAST_PARENT, -1, 1'b0, shape);
    while (shape.root_stage == int'(LAST_PARENT) && shape.nodes[LAST_PARENT][0].count < 4) begin
      grow_step(family, vrf, shape);
    end
    repair_setup(family, vrf, kind, shape, rc);
    if (!rc.ok) begin
      fail($sformatf("%s: no leaf could be set up for the merge", what));
      return;
    end

    if (!parent_word) begin
      // The sibling takes a filler and gives it back with the flips armed
      locate(vrf, family, first_key_of(family, rc.sibling), at);
      if (pair_filler(vrf, family, at, 1, int'(at.leaf_node.count) - 1, 1'b0, filler_start,
                      filler_len)) begin
        strict_command(route_cmd(OP_INSERT, family, vrf, filler_start, filler_len, 20'h7E001),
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
      ok = ok && repair_ready(vrf, family, kind, rc.start, rc.len, rc.leaf, rc.sibling) &&
          rc.sibling == int'(inject_hit_address);
      stage = LAST_STAGE;
      ptr   = rc.sibling;
    end else begin
      // A split of the root's first leaf rewrites the root with the flips
      hem_root_t root;
      int        other;
      locate(vrf, family, {rc.start, CODE_W'(rc.len)}, at);
      other = int'(at.parent_node.children[0]);
      if (other != rc.leaf && other != rc.sibling && at.parent_node.count + 1 <= full) begin
        order_key_t keep[$];
        keep = '{{rc.start, CODE_W'(rc.len)}, {rc.start + block_size(family, rc.len), CODE_W'(0)}};
        adjust_leaf(vrf, family, first_key_of(family, other), full, keep, shape, ok);
        locate(vrf, family, first_key_of(family, other), at);
        ok = ok && int'(at.leaf_node.count) == int'(full) &&
            pair_filler(vrf, family, at, 0, int'(at.leaf_node.count), 1'b0, filler_start,
                        filler_len);
      end
      if (ok) begin
        maint_quiet();
        hits_before = inject_hits;
        inject_arm(TARGET_NODE, lane, LAST_PARENT, int'(family), 1'b1, 0, 2);
        strict_command(route_cmd(OP_INSERT, family, vrf, filler_start, filler_len, 20'h7E002),
                       shape);
        inject.armed = 1'b0;
        ok = last_ok() && inject_hits != hits_before;
      end
      root = mirror_root(0, vrf, family);
      ok = ok && repair_ready(vrf, family, kind, rc.start, rc.len, rc.leaf, rc.sibling) &&
          root.valid && int'(root.stage) == int'(LAST_PARENT) &&
          int'(root.ptr) == int'(inject_hit_address);
      stage = LAST_PARENT;
      ptr   = int'(root.ptr);
    end
    if (!ok) begin
      fail($sformatf("%s: set-up missed: leaf %0d of %0d entries, sibling %0d of %0d, flips in word %0d",
                     what, rc.leaf, leaf_count_of(family, rc.leaf), rc.sibling,
                     leaf_count_of(family, rc.sibling), inject_hit_address));
      maint_quiet();
      return;
    end
    note($sformatf("%s: leaf %0d, sibling %0d, flips in stage %0d word %0d", what, rc.leaf,
                   rc.sibling, stage, ptr));
    maint_mark(TARGET_NODE, lane, vrf, family, stage, ptr);

    // The delete under test
    cmd = hot_cmd(route_cmd(OP_DELETE, family, vrf, rc.start, rc.len, 20'h0));
    hot_leaf(vrf, family, leaf_node(family, rc.sibling));
    hot_leaf(vrf, family, leaf_node(family, rc.leaf));
    fault_count(faulted);
    ecc_clear();
    errors_before = lookup_errors();
    check_tree(vrf, family, prior);
    maint_count_start();
    maint_command(cmd, ST_SUCCESS, vrf);
    maint_seen(what);
    check_tree(vrf, family, shape);
    check_values(vrf, family);
    if (shape.nodes[LAST_STAGE].size() != prior.nodes[LAST_STAGE].size() - 1) begin
      fail($sformatf("%s: %0d leaves after the merge, %0d before", what,
                     shape.nodes[LAST_STAGE].size(), prior.nodes[LAST_STAGE].size()));
    end else begin
      pass();
    end
    maint_clean_checks(vrf, faulted, what);

    // The command took the word from its clean copy, which is not counted,
    // so the count is the lookups' own, and a lookup met the word first
    reg_read(REG_ECC_UNCORRECTABLE, count);
    if (longint'(count) != longint'(lookup_errors() - errors_before)) begin
      fail($sformatf("%s: ECC_UNCORRECTABLE %0d, %0d lookups answered error", what, count,
                     lookup_errors() - errors_before));
    end else begin
      pass();
    end
    reg_read(REG_ECC_LOG_STATUS, status);
    reg_read(REG_ECC_LOG_WORD, logged);
    if (!status[0] || status[4] != 1'(lane) || status[12:8] != 5'(class_of(family, stage)) ||
        logged[16:0] != 17'(ptr)) begin
      fail($sformatf("%s: ECC_LOG_STATUS 0x%08h ECC_LOG_WORD 0x%08h, expected replica %0d source %0d word %0d",
                     what, status, logged, lane, class_of(family, stage), ptr));
    end else begin
      pass();
    end
    expect_irq_ecc(1'b1, what);
    quiet_sweep('{vrf}, 8);
    maint_damage.valid = 1'b0;
  endtask

  task automatic test_ecc_sibling_replica();
    int unsigned vrf = REPLICA_VRF;
    maint_start();
    for (int f = 0; f < 2; f++) begin
      for (int lane = 1; lane >= 0; lane--) begin
        for (int parent_word = 0; parent_word < 2; parent_word++) begin
          replica_case(1'(f), lane, parent_word[0], vrf);
          vrf++;
        end
      end
    end
    maint_quiet();
    if (special_status.num() != 0) begin
      fail($sformatf("%0d predicted completions never seen", special_status.num()));
    end
    $display("lookups judged with a completion on the port before its write was stored: %0d",
             port_decided);
  endtask

  // MAP WRITE OVER A PARTLY APPLIED INSERT
  // An insert whose start entry and boundary fall in two leaves A and C
  // walks over the leaf B between them, which holds flips in both replicas,
  // so it stops after its first write and leaves its entries in the tree.
  // The testbench then takes its flips back out of B, the fault is cleared
  // and every route the model holds is deleted. The VRF has no route, but
  // its tree still holds words, so the map write must be refused.
  bit          heal_request = 1'b0;
  logic        heal_family;
  int unsigned heal_stage;
  int unsigned heal_ptr;
  int unsigned heal_done = 0;

  `define HEM_HEAL_RAM(l, s, f) dut.g_lane[l].u_lane.g_stage[s].g_used.u_stage.g_family[f].g_mem.u_mem.u_ram

  // The word is written back through the RAM port with the flips of the
  // last injection undone, while no lookup, command or scrub uses it. The
  // flip buffer and the pointer are wider than the port, so the forces
  // truncate on purpose.
  /* verilator lint_off WIDTHTRUNC */
  for (genvar l = 0; l < LANES; l++) begin : g_heal
    for (genvar s = 0; s < CFG.stages; s++) begin : g_stage
      for (genvar f = 0; f < 2; f++) begin : g_family
        if (has_memory(CFG, 1'(f), s)) begin : g_mem
          logic [INJECT_W-1:0] healed_word;

          always @(negedge clk) begin
            if (heal_request && heal_family == 1'(f) && heal_stage == s) begin
              healed_word = g_inject[l].g_stage[s].g_family[f].g_mem.node_word;
              healed_word[inject_hit_bits[0]] = !healed_word[inject_hit_bits[0]];
              healed_word[inject_hit_bits[1]] = !healed_word[inject_hit_bits[1]];
              force `HEM_HEAL_RAM(l, s, f).en_i = 1'b1;
              force `HEM_HEAL_RAM(l, s, f).write_i = 1'b1;
              force `HEM_HEAL_RAM(l, s, f).addr_i = heal_ptr;
              force `HEM_HEAL_RAM(l, s, f).wdata_i = healed_word;
              @(posedge clk);
              #1;
              release `HEM_HEAL_RAM(l, s, f).en_i;
              release `HEM_HEAL_RAM(l, s, f).write_i;
              release `HEM_HEAL_RAM(l, s, f).addr_i;
              release `HEM_HEAL_RAM(l, s, f).wdata_i;
              heal_done++;
            end
          end
        end
      end
    end
  end

  /* verilator lint_on WIDTHTRUNC */

  `undef HEM_HEAL_RAM

  task automatic heal_node(logic family, int unsigned stage, int unsigned ptr);
    int unsigned heals = heal_done;
    heal_family = family;
    heal_stage = stage;
    heal_ptr = ptr;
    heal_request = 1'b1;
    wait (heal_done == heals + LANES);
    heal_request = 1'b0;
    repeat (2) @(posedge clk);
  endtask

  // Leaves A, B and C under the root and the route from A to C.
  task automatic partial_route(logic family, int unsigned vrf, tree_shape_t shape,
                               output bit found, output tree_addr_t start, output int unsigned len,
                               output int middle);
    hem_node_t root = mirror_node(0, family, LAST_PARENT, shape.ptrs[LAST_PARENT][0]);
    found = 1'b0;
    for (int unsigned i = 0; i + 2 <= int'(root.count) && !found; i++) begin
      tree_addr_t low = root.entries[i].addr;
      tree_addr_t high = root.entries[i+1].addr;
      hem_node_t  inner = leaf_node(family, root.children[i+1]);
      for (int unsigned l = tree_bits(family); l >= 2; l--) begin
        tree_addr_t size = block_size(family, l);
        tree_addr_t first = low & ~(size - 1);
        search_t    at_start;
        search_t    at_end;
        if (first + (size - 1) < high) continue;
        if (!has_end(family, first, l) || route_known(vrf, family, first, l)) break;
        search_tree(vrf, family, {first, CODE_W'(l)}, at_start);
        search_tree(vrf, family, {first + size, CODE_W'(0)}, at_end);
        if (at_start.leaf < 0 || at_end.leaf < 0 || at_start.leaf == at_end.leaf) break;
        if (at_start.leaf == int'(root.children[i+1]) || at_end.leaf == int'(root.children[i+1])) break;
        if (inner.entries[0].addr < first || inner.entries[inner.count-1].addr >= first + size) break;
        start = first;
        len = l;
        middle = int'(root.children[i+1]);
        found = 1'b1;
        break;
      end
    end
  endtask

  task automatic map_partial_family(logic family, int unsigned vrf);
    string       what = $sformatf("vrf %0d %s", vrf, family_name(family));
    tree_shape_t shape;
    tree_addr_t  start;
    int unsigned len;
    int          middle;
    bit          found;
    hem_node_t   inner;
    tree_addr_t  filler_start;
    int unsigned filler_len;
    int unsigned hits_before;
    int unsigned faulted;
    int unsigned used_before[2][NUM_CLASSES];
    int unsigned used_after;
    hem_ref_table t;
    route_key_t  keys[$];
    logic [31:0] data;
    hem_root_t   root;

    gen.traffic_vrfs = '{vrf};
    traffic_on = 1'b1;
    grow_to(family, vrf, LAST_PARENT, -1, 1'b0, shape);
    while (shape.root_stage == int'(LAST_PARENT) && shape.nodes[LAST_PARENT][0].count < 4) begin
      grow_step(family, vrf, shape);
    end
    partial_route(family, vrf, shape, found, start, len, middle);
    if (!found) begin
      fail($sformatf("%s: no route reaches from one leaf over a whole leaf to a third", what));
      return;
    end

    // Flips in both replicas of the middle leaf
    inner = leaf_node(family, middle);
    if (!pick_filler(vrf, family, inner, 2, filler_start, filler_len)) begin
      fail($sformatf("%s: no room in leaf %0d", what, middle));
      return;
    end
    traffic_on = 1'b0;
    wait_lookups();
    hits_before = inject_hits;
    inject_arm(TARGET_NODE, BOTH_LANES, LAST_STAGE, int'(family), 1'b1, 0, 2);
    strict_command(route_cmd(OP_INSERT, family, vrf, filler_start, filler_len, 20'h7F001), shape);
    inject.armed = 1'b0;
    if (!last_ok() || inject_hits == hits_before || int'(inject_hit_address) != middle) begin
      fail($sformatf("%s: flips landed in word %0d, the middle leaf is %0d", what,
                     inject_hit_address, middle));
      return;
    end
    damaged.push_back('{vrf: vrf, family: family, has_cmd: 1'b0, cmd: '0, ptr: middle});
    note($sformatf("%s: insert %s over leaf %0d, which holds flips in both replicas", what,
                   route_text(family, start, len), middle));
    ecc_case(route_cmd(OP_INSERT, family, vrf, start, len, 20'h7F002), ST_PARTIAL, 1'b1,
             $sformatf("%s: two-leaf insert whose walk meets a damaged leaf", what));

    // The flips go, the fault is cleared and every route is deleted
    heal_node(family, LAST_STAGE, middle);
    for (int d = damaged.size() - 1; d >= 0; d--) if (damaged[d].vrf == vrf) damaged.delete(d);
    fault_count(faulted);
    fault_clear(vrf);
    fault_expect(vrf, 1'b0, (faulted == 0) ? 0 : faulted - 1, $sformatf("%s: flag cleared", what));
    fault_irq_expect(1'b0, $sformatf("%s: flag cleared", what));
    t = model.get_table(vrf, family);
    keys = t.route_list;
    foreach (keys[i]) begin
      submit(CASE_PART, delete_of(family, vrf, keys[i]));
    end
    wait_stored(CASE_PART);
    if (!model.vrf_empty(vrf)) begin
      fail($sformatf("%s: %0d routes left after deleting every route", what, t.size()));
    end
    root = mirror_root(0, vrf, family);
    if (root.valid !== 1'b1) begin
      fail($sformatf("%s: the tree holds no word after the partly applied insert and the deletes",
                     what));
    end
    note($sformatf("%s: no route in the model, root valid %0d in stage %0d", what, root.valid,
                   root.stage));

    // The map write is refused and moves no account
    for (int p = 0; p < 2; p++) begin
      for (int c = 0; c < 2 * MAX_STAGES; c++) begin
        if (class_depth(c) != 0) acct_read(p, c, REG_ACCOUNT_USED, used_before[p][c]);
      end
    end
    reg_write(REG_IRQ_STATUS, IRQ_MAP_REFUSED);
    reg_write(REG_MAP_VRF, vrf);
    reg_write(REG_MAP_PARTITION, 1);
    reg_read(REG_MAP_STATUS, data);
    if (data[1] != 1'b1) begin
      fail($sformatf("%s: map write to partition 1 taken (MAP_STATUS 0x%08h) while the tree holds words",
                     what, data));
    end else begin
      pass();
    end
    reg_read(REG_MAP_PARTITION, data);
    if (data[3:0] != 4'(CASE_PART)) begin
      fail($sformatf("%s: MAP_PARTITION reads %0d after a refused write, expected %0d", what,
                     data[3:0], CASE_PART));
    end else begin
      pass();
    end
    reg_expect(REG_IRQ_STATUS, IRQ_MAP_REFUSED, IRQ_MAP_REFUSED, "IRQ_STATUS.MAP_REFUSED");
    reg_write(REG_IRQ_STATUS, IRQ_MAP_REFUSED);
    for (int p = 0; p < 2; p++) begin
      for (int c = 0; c < 2 * MAX_STAGES; c++) begin
        if (class_depth(c) == 0) continue;
        acct_read(p, c, REG_ACCOUNT_USED, used_after);
        if (used_after != used_before[p][c]) begin
          fail($sformatf("%s: partition %0d class %0d ACCT_USED %0d, %0d before the map write",
                         what, p, c, used_after, used_before[p][c]));
        end else begin
          pass();
        end
      end
    end

    // No new fault, and an empty VRF still moves and comes back
    fault_expect(vrf, 1'b0, (faulted == 0) ? 0 : faulted - 1,
                 $sformatf("%s: after the refused map write", what));
    map_vrf(vrf + 8, 1, 1'b1);
    map_vrf(vrf + 8, CASE_PART, 1'b1);
  endtask

  task automatic test_map_partial();
    start_test();
    tree_test_defaults();
    damaged.delete();
    ecc_setup();
    reg_write(REG_IRQ_ENABLE, FAULT_IRQ_BIT | IRQ_MAP_REFUSED);
    map_partial_family(FAM_V4, MAP_PARTIAL_VRF);
    map_partial_family(FAM_V6, MAP_PARTIAL_VRF + 1);
    damaged.delete();
    traffic_on = 1'b0;
    if (special_status.num() != 0) begin
      fail($sformatf("%0d predicted completions never seen", special_status.num()));
    end
  endtask

  // DISPATCH
  initial
    forever begin
      wait (test_go == UPDATE_TEST_BASE + 1);
      test_delete_sibling();
      test_go = 0;
    end

  initial
    forever begin
      wait (test_go == UPDATE_TEST_BASE + 2);
      test_ecc_sibling_replica();
      test_go = 0;
    end

  initial
    forever begin
      wait (test_go == UPDATE_TEST_BASE + 3);
      test_map_partial();
      test_go = 0;
    end
