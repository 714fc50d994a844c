  // TWO-LEAF AND INTERNAL-ENTRY COMMANDS
  // Trees are grown in address order, which leaves every node but the
  // rightmost of each stage at its minimum. The command under test is then
  // aimed at entries found in the testbench copy of the tree. Every command
  // of these tests is one the specification carries out, so status 9 is a
  // failure here.
  localparam int unsigned LAST_PARENT = LAST_STAGE - 1;
  localparam int unsigned CASE_PART = 0;

  typedef logic [ADDR_W-1:0] tree_addr_t;

  function automatic int unsigned tree_bits(logic family);
    return family ? V6_TREE_BITS : V4_BITS;
  endfunction

  function automatic tree_addr_t key_addr(order_key_t key);
    return key[ADDR_W+CODE_W-1:CODE_W];
  endfunction

  function automatic int unsigned key_code(order_key_t key);
    return int'(key[CODE_W-1:0]);
  endfunction

  function automatic order_key_t entry_key(hem_node_t node, int unsigned i);
    return {node.entries[i].addr, node.entries[i].code};
  endfunction

  function automatic addr_t tree_to_addr(logic family, tree_addr_t address);
    if (family == FAM_V6) return {address, 64'd0};
    return {address[31:0], 96'd0};
  endfunction

  function automatic tree_addr_t block_size(logic family, int unsigned len);
    return tree_addr_t'(1) << (tree_bits(family) - len);
  endfunction

  // Whether a route of this start and length ends below the all-ones address.
  function automatic bit has_end(logic family, tree_addr_t start, int unsigned len);
    tree_addr_t last = start + block_size(family, len) - 1;
    if (family == FAM_V6) return last != '1;
    return last < 64'hFFFF_FFFF;
  endfunction

  function automatic hem_cmd_t route_cmd(hem_opcode_e opcode, logic family, int unsigned vrf,
                                         tree_addr_t start, int unsigned len,
                                         logic [NH_W-1:0] next_hop);
    return gen.make_cmd(opcode, family, vrf, to_key(family, tree_to_addr(family, start), '0), len,
                        next_hop);
  endfunction

  function automatic bit route_known(int unsigned vrf, logic family, tree_addr_t start,
                                     int unsigned len);
    return model.route_exists(vrf, family, tree_to_addr(family, start), len);
  endfunction

  function automatic string key_text(logic family, order_key_t key);
    return $sformatf("{%h, %0d}", family ? key_addr(key) : 64'(key_addr(key)), key_code(key));
  endfunction

  // Runs one command alone, checks the tree and counts what changed in its
  // shape.
  task automatic strict_command(hem_cmd_t cmd, ref tree_shape_t shape);
    tree_shape_t new_shape;
    submit(CASE_PART, cmd);
    wait_stored(CASE_PART);
    check_tree(cmd.vrf, cmd.family, new_shape);
    classify(cmd.family, cmd.opcode == OP_DELETE, shape, new_shape);
    shape = new_shape;
  endtask

  // Lookup traffic pauses while a sweep drains.
  task automatic quiet_sweep(int unsigned vrfs[$], int unsigned random_keys);
    bit was_on = traffic_on;
    traffic_on = 1'b0;
    sweep(vrfs, random_keys);
    traffic_on = was_on;
  endtask

  function automatic bit last_ok();
    return last_status[CASE_PART] == ST_SUCCESS;
  endfunction

  // GROWTH
  int unsigned grown[int];  // next spaced route per table

  task automatic grow_step(logic family, int unsigned vrf, ref tree_shape_t shape);
    int id = model.table_id(vrf, family);
    if (!grown.exists(id)) grown[id] = 0;
    strict_command(spaced_cmd(OP_INSERT, family, vrf, grown[id], 1'b0), shape);
    grown[id]++;
  endtask

  // Grows a tree in address order until its root sits in the given stage
  // and, when a count is given, the rightmost node above the leaves holds
  // that many entries.
  task automatic grow_to(logic family, int unsigned vrf, int unsigned root_stage,
                         int parent_count, bit grouped, ref tree_shape_t shape);
    int unsigned steps = 0;
    check_tree(vrf, family, shape);
    forever begin
      bit root_ok = shape.root_stage >= 0 && shape.root_stage <= int'(root_stage);
      bit count_ok = parent_count < 0 ||
          (shape.nodes[LAST_PARENT].size() != 0 &&
           shape.nodes[LAST_PARENT][$].count == parent_count);
      if (root_ok && shape.root_stage < int'(root_stage)) begin
        fail($sformatf("vrf %0d family %0d: root passed stage %0d while growing", vrf, family,
                       root_stage));
        return;
      end
      if (root_ok && count_ok) return;
      if (grouped) grouped_step(family, vrf, shape);
      else grow_step(family, vrf, shape);
      steps++;
      if (steps > 3000) begin
        fail($sformatf("vrf %0d family %0d: tree shape not reached in 3,000 inserts", vrf, family));
        return;
      end
    end
  endtask

  // LEAVES
  function automatic int unsigned edge_leaf(logic family, int unsigned stage, int unsigned ptr,
                                            bit rightmost);
    while (stage < LAST_STAGE) begin
      hem_node_t node = mirror_node(0, family, stage, ptr);
      ptr   = int'(rightmost ? node.children[node.count] : node.children[0]);
      stage = stage + 1;
    end
    return ptr;
  endfunction

  function automatic hem_node_t leaf_node(logic family, int unsigned ptr);
    return mirror_node(0, family, LAST_STAGE, ptr);
  endfunction

  // Shortest route whose start entry sorts between low and the separator
  // and whose boundary sorts between the separator and high, so that the
  // two are searched into the leaves on either side of the separator.
  function automatic bit span_route(int unsigned vrf, logic family, order_key_t separator,
                                    order_key_t low, order_key_t high, output tree_addr_t start,
                                    output int unsigned len);
    for (int unsigned l = tree_bits(family); l >= 1; l--) begin
      tree_addr_t size = block_size(family, l);
      tree_addr_t first = key_addr(separator) & ~(size - 1);
      order_key_t start_key = {first, CODE_W'(l)};
      order_key_t end_key = {first + size, CODE_W'(0)};
      if (!has_end(family, first, l)) continue;
      if (start_key <= low || start_key >= separator) continue;
      if (end_key <= separator || end_key >= high) continue;
      if (route_known(vrf, family, first, l)) continue;
      start = first;
      len   = l;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // A route that adds entries only to this leaf: two entries strictly
  // between two neighbours, or one start entry just below a boundary that
  // it then shares.
  function automatic bit pick_filler(int unsigned vrf, logic family, hem_node_t leaf,
                                     int unsigned need, output tree_addr_t start,
                                     output int unsigned len);
    int unsigned bits = tree_bits(family);
    if (need >= 2) begin
      for (int unsigned i = 0; i + 1 < int'(leaf.count); i++) begin
        tree_addr_t low = leaf.entries[i].addr;
        tree_addr_t high = leaf.entries[i+1].addr;
        if (high - low < 4) continue;
        for (int unsigned l = 1; l <= bits; l++) begin
          tree_addr_t size = block_size(family, l);
          tree_addr_t first = (low & ~(size - 1)) + size;
          if (first <= low || first + size >= high || first + size < first) continue;
          if (l + 2 <= bits) begin
            l     = l + 2;
            size  = block_size(family, l);
            first = (low & ~(size - 1)) + size;
          end
          if (route_known(vrf, family, first, l)) break;
          start = first;
          len   = l;
          return 1'b1;
        end
      end
    end
    for (int unsigned i = 1; i < int'(leaf.count); i++) begin
      tree_addr_t below = leaf.entries[i].addr - 1;
      if (leaf.entries[i].code != 0 || below <= leaf.entries[i-1].addr) continue;
      if (route_known(vrf, family, below, bits)) continue;
      start = below;
      len   = bits;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // Fills the leaf that a key is searched into up to the given count.
  task automatic fill_leaf(int unsigned vrf, logic family, order_key_t probe, int unsigned target,
                           ref tree_shape_t shape);
    for (int round = 0; round < 20; round++) begin
      search_t    found;
      hem_node_t  leaf;
      tree_addr_t start;
      int unsigned len;
      search_tree(vrf, family, probe, found);
      if (found.leaf < 0) begin
        fail($sformatf("fill: %s is held above the leaves", key_text(family, probe)));
        return;
      end
      leaf = leaf_node(family, found.leaf);
      if (int'(leaf.count) >= target) return;
      if (!pick_filler(vrf, family, leaf, target - int'(leaf.count), start, len)) begin
        fail($sformatf("fill: no room for a route in the leaf of %s", key_text(family, probe)));
        return;
      end
      strict_command(route_cmd(OP_INSERT, family, vrf, start, len, 20'(16'hF000 + round)), shape);
      if (!last_ok()) return;
    end
    fail($sformatf("fill: leaf of %s not filled in 20 inserts", key_text(family, probe)));
  endtask

  // TWO-LEAF INSERTS
  int unsigned two_leaf_inserts[2][MAX_STAGES];  // by stage of the separator
  int unsigned shared_parent_splits[2];
  int unsigned full_root_splits[2];

  // Inserts a route whose start entry and boundary are searched into the
  // leaves on either side of one separator, both filled first so that both
  // split in the one command. Returns the shapes before and after it.
  task automatic two_leaf_insert(logic family, int unsigned vrf, int unsigned stage,
                                 int node_index, int entry_index, bit want_start, output bit done,
                                 ref tree_shape_t shape, output tree_shape_t prior);
    int unsigned ptr;
    hem_node_t   node;
    order_key_t  separator;
    order_key_t  start_key;
    order_key_t  end_key;
    hem_node_t   left;
    hem_node_t   right;
    search_t     start_search;
    search_t     end_search;
    tree_addr_t  start;
    int unsigned len;
    int unsigned full = max_entries(CFG, family);
    string       name = $sformatf("vrf %0d %s", vrf, family ? "IPv6" : "IPv4");

    done = 1'b0;
    check_tree(vrf, family, shape);
    if (shape.ptrs[stage].size() == 0) begin
      fail($sformatf("%s: no node in stage %0d", name, stage));
      return;
    end
    if (node_index < 0) node_index = shape.ptrs[stage].size() - 1;
    ptr  = shape.ptrs[stage][node_index];
    node = mirror_node(0, family, stage, ptr);
    if (entry_index < 0 || entry_index >= int'(node.count)) entry_index = int'(node.count) / 2;

    // Separators nearest the one asked for, a start entry when wanted
    begin
      bit found = 1'b0;
      for (int distance = 0; distance < int'(node.count) && !found; distance++) begin
        for (int side = 0; side < 2 && !found; side++) begin
          int index = (side != 0) ? entry_index + distance : entry_index - distance;
          if (index < 0 || index >= int'(node.count)) continue;
          separator = entry_key(node, index);
          if (want_start && key_code(separator) == 0) continue;
          left = leaf_node(family, edge_leaf(family, stage + 1, node.children[index], 1'b1));
          right = leaf_node(family, edge_leaf(family, stage + 1, node.children[index+1], 1'b0));
          if (!span_route(vrf, family, separator, entry_key(left, 0),
                          entry_key(right, right.count - 1), start, len)) begin
            continue;
          end
          if (want_start && start != key_addr(separator)) continue;
          found = 1'b1;
        end
      end
      if (!found) begin
        fail($sformatf("%s: no route spans a separator of stage %0d%s", name, stage,
                       want_start ? " from the address of a start entry" : ""));
        return;
      end
    end
    start_key = {start, CODE_W'(len)};
    end_key   = {start + block_size(family, len), CODE_W'(0)};

    fill_leaf(vrf, family, start_key, full, shape);
    fill_leaf(vrf, family, end_key, full, shape);
    search_tree(vrf, family, start_key, start_search);
    search_tree(vrf, family, end_key, end_search);
    if (start_search.leaf < 0 || end_search.leaf < 0 || start_search.leaf == end_search.leaf ||
        start_search.leaf_count != int'(full) || end_search.leaf_count != int'(full)) begin
      fail($sformatf(
           "%s: set-up for separator %s missed: leaves %0d and %0d holding %0d and %0d entries",
           name,
           key_text(
               family, separator
           ),
           start_search.leaf,
           end_search.leaf,
           start_search.leaf_count,
           end_search.leaf_count
           ));
      return;
    end

    note($sformatf("%s: insert /%0d over separator %s of stage %0d, two full leaves", name, len,
                   key_text(family, separator), stage));
    prior = shape;
    strict_command(route_cmd(OP_INSERT, family, vrf, start, len, 20'(16'h7000 + stage)), shape);
    if (!last_ok()) return;
    if (shape.nodes[LAST_STAGE].size() != prior.nodes[LAST_STAGE].size() + 2) begin
      fail($sformatf("%s: %0d leaves before and %0d after an insert that splits two full leaves",
                     name, prior.nodes[LAST_STAGE].size(), shape.nodes[LAST_STAGE].size()));
      return;
    end
    pass();
    two_leaf_inserts[family][stage]++;
    done = 1'b1;
  endtask

  // Separators at every stage from the root down to the leaves' parents.
  task automatic two_leaf_levels(logic family, int unsigned vrf, int unsigned levels);
    tree_shape_t shape;
    tree_shape_t prior;
    bit done;
    grow_to(family, vrf, LAST_STAGE + 1 - levels, -1, 1'b0, shape);
    for (int unsigned stage = LAST_STAGE + 1 - levels; stage <= LAST_PARENT; stage++) begin
      two_leaf_insert(family, vrf, stage, 0, -1, 1'b0, done, shape, prior);
    end
    quiet_sweep('{vrf}, 8);
  endtask

  task automatic test_tree_two_leaf();
    int unsigned levels[2] = '{3, 4};
    void'($value$plusargs("LEVELS_V4=%d", levels[0]));
    void'($value$plusargs("LEVELS_V6=%d", levels[1]));
    start_test();
    tree_test_defaults();
    gen.traffic_vrfs = '{21, 22};
    traffic_on = 1'b1;
    two_leaf_levels(FAM_V4, 21, levels[0]);
    two_leaf_levels(FAM_V6, 22, levels[1]);
    traffic_on = 1'b0;
    wait_lookups();
    for (int f = 0; f < 2; f++) begin
      for (int unsigned s = LAST_STAGE + 1 - levels[f]; s <= LAST_PARENT; s++) begin
        expect_cover($sformatf("%s two-leaf insert over a separator in stage %0d",
                               (f != 0) ? "IPv6" : "IPv4", s), two_leaf_inserts[f][s]);
      end
    end
    check_words("after the two-leaf inserts");
  endtask

  // SHARED PARENT FILLING UP
  // The two leaf splits each move an entry into a parent one short of
  // full, so the parent splits in the same command. With the parent as the
  // root the tree grows by one level. Tree full is the right answer only
  // for a root in the family's top stage, which the reduced tree never
  // reaches here, so both commands must complete whole.
  task automatic shared_parent(logic family, int unsigned vrf, bit at_root);
    tree_shape_t shape;
    tree_shape_t prior;
    bit done;
    int unsigned full = max_entries(CFG, family);
    string name = $sformatf("vrf %0d %s", vrf, family ? "IPv6" : "IPv4");

    // The grouped table moves start entries up as well as boundaries, so
    // the insert can start at a separator's own address with a shorter
    // length, as in the case at the proof size.
    grow_to(family, vrf, at_root ? LAST_PARENT : LAST_PARENT - 1, full - 1, 1'b1, shape);
    if (at_root && shape.root_stage != int'(LAST_PARENT)) begin
      fail($sformatf("%s: root in stage %0d, planned %0d", name, shape.root_stage, LAST_PARENT));
      return;
    end
    two_leaf_insert(family, vrf, LAST_PARENT, -1, int'(full) - 3, 1'b1, done, shape, prior);
    if (!done) return;
    if (at_root) begin
      if (shape.root_stage != prior.root_stage - 1) begin
        fail($sformatf("%s: root in stage %0d after a root split from stage %0d", name,
                       shape.root_stage, prior.root_stage));
      end else begin
        pass();
        full_root_splits[family]++;
      end
    end else if (shape.nodes[LAST_PARENT].size() != prior.nodes[LAST_PARENT].size() + 1) begin
      fail($sformatf("%s: %0d parents of leaves before and %0d after the parent split", name,
                     prior.nodes[LAST_PARENT].size(), shape.nodes[LAST_PARENT].size()));
    end else begin
      pass();
      shared_parent_splits[family]++;
    end
    quiet_sweep('{vrf}, 8);
  endtask

  task automatic test_tree_shared_parent();
    start_test();
    tree_test_defaults();
    gen.traffic_vrfs = '{23, 24, 25, 26};
    traffic_on = 1'b1;
    shared_parent(FAM_V4, 23, 1'b1);
    shared_parent(FAM_V6, 24, 1'b1);
    shared_parent(FAM_V4, 25, 1'b0);
    shared_parent(FAM_V6, 26, 1'b0);
    traffic_on = 1'b0;
    wait_lookups();
    for (int f = 0; f < 2; f++) begin
      expect_cover($sformatf("%s root split by two leaf splits", (f != 0) ? "IPv6" : "IPv4"),
                   full_root_splits[f]);
      expect_cover($sformatf("%s parent split by two leaf splits", (f != 0) ? "IPv6" : "IPv4"),
                   shared_parent_splits[f]);
    end
    check_words("after the shared-parent inserts");
  endtask

  // INTERNAL ENTRIES
  // The grouped table: group k covers 16 units and holds a covering route
  // over its first eight units, routes at units 2, 4, 6, 10 and 12, and in
  // odd groups a longer route sharing the start of unit 2 (unit 14 in even
  // groups). Grown in address order, its entries land in every stage, and
  // the commands below are aimed at those found above the leaves.
  typedef enum int unsigned {
    IC_REPLACE,           // replace of a route whose start entry is internal
    IC_SHARED_BOUNDARY,   // insert whose boundary exists in an internal node
    IC_DEL_START_OWN,     // delete, internal start entry holding the value at s
    IC_DEL_START_OTHER,   // delete, internal start entry, a longer route starts at s
    IC_DEL_BOUNDARY,      // delete, lone internal boundary, predecessor in the start's leaf
    IC_DEL_BOUNDARY_FAR,  // the same with the predecessor in another leaf
    IC_DEL_BOUNDARY_KEPT, // delete, internal boundary shared with another route
    IC_DEL_BOTH,          // delete, start entry and boundary both internal
    IC_DEL_TWO_LEAF,      // delete, start and boundary in two leaves at their minimum
    IC_INSERT_UNDER,      // insert of a shorter route at the start of an internal start entry
    IC_COUNT
  } internal_case_e;

  int unsigned internal_cases[2][IC_COUNT];
  int unsigned two_leaf_merges[2];
  int unsigned two_leaf_borrows[2];

  function automatic string internal_case_name(internal_case_e c);
    case (c)
      IC_REPLACE: return "replace with an internal start entry";
      IC_SHARED_BOUNDARY: return "insert sharing an internal boundary";
      IC_DEL_START_OWN: return "delete of an internal start entry holding the value at s";
      IC_DEL_START_OTHER: return "delete of an internal start entry under a longer route";
      IC_DEL_BOUNDARY: return "delete of an internal boundary";
      IC_DEL_BOUNDARY_FAR:
      return "delete of an internal boundary whose predecessor is in another leaf";
      IC_DEL_BOUNDARY_KEPT: return "delete lowering the count of an internal boundary";
      IC_DEL_BOTH: return "delete with both entries internal";
      IC_DEL_TWO_LEAF: return "delete from two leaves at their minimum";
      IC_INSERT_UNDER: return "insert under a longer route with an internal start entry";
      default: return "none";
    endcase
  endfunction

  function automatic tree_addr_t unit_addr(logic family, int unsigned unit);
    if (family == FAM_V6) return {16'h2001, 32'(unit), 16'h0};
    return 64'(32'h0A00_0000 + 32'(unit) * 32'h100);
  endfunction

  // A unit is one /24, or one /48 holding a /56 at its start, as in the
  // spaced routes.
  function automatic int unsigned block_len(logic family);
    return family ? 48 : 24;
  endfunction

  function automatic int unsigned route_len(logic family);
    return family ? 56 : 24;
  endfunction

  // Route n of the grouped table, seven per group in address order except
  // the route at unit 14 of even groups.
  localparam int unsigned GROUP_UNITS[4] = '{4, 6, 10, 12};
  localparam int unsigned GROUP_ROUTES = 7;
  int unsigned grouped_next[int];

  function automatic hem_cmd_t grouped_cmd(logic family, int unsigned vrf, int unsigned n);
    int unsigned group = n / GROUP_ROUTES;
    int unsigned position = n % GROUP_ROUTES;
    int unsigned base = 16 * group;
    int unsigned len = route_len(family);
    logic [NH_W-1:0] hop = 20'(n + 1);
    case (position)
      0: return route_cmd(OP_INSERT, family, vrf, unit_addr(family, base), block_len(family) - 3,
                          hop);
      1: return route_cmd(OP_INSERT, family, vrf, unit_addr(family, base + 2), len, hop);
      2: begin
        if (group % 2 == 1) begin
          return route_cmd(OP_INSERT, family, vrf, unit_addr(family, base + 2), len + 1, hop);
        end
        return route_cmd(OP_INSERT, family, vrf, unit_addr(family, base + 14), len, hop);
      end
      default:
      return route_cmd(OP_INSERT, family, vrf, unit_addr(family, base + GROUP_UNITS[position-3]),
                       len, hop);
    endcase
  endfunction

  task automatic grouped_step(logic family, int unsigned vrf, ref tree_shape_t shape);
    int id = model.table_id(vrf, family);
    if (!grouped_next.exists(id)) grouped_next[id] = 0;
    strict_command(grouped_cmd(family, vrf, grouped_next[id]), shape);
    grouped_next[id]++;
  endtask

  task automatic grouped_build(logic family, int unsigned vrf, int unsigned levels,
                               int unsigned extra_groups, ref tree_shape_t shape);
    grow_to(family, vrf, LAST_STAGE + 1 - levels, -1, 1'b1, shape);
    for (int unsigned k = 0; k < extra_groups * GROUP_ROUTES; k++) grouped_step(family, vrf, shape);
    note($sformatf("grouped table vrf %0d %s: %0d routes, root in stage %0d", vrf,
                   family ? "IPv6" : "IPv4", grouped_next[model.table_id(vrf, family)],
                   shape.root_stage));
  endtask

  // Where a route's entries sit.
  typedef struct {
    route_key_t route;
    tree_addr_t start;
    int unsigned len;
    bit         has_boundary;
    search_t    start_search;
    search_t    end_search;
    bit         start_internal;
    bit         end_internal;
    int unsigned start_value_len;
    int unsigned end_count;
    int          end_pred_leaf;  // leaf holding the entry just below an internal boundary
  } placement_t;

  // Leaf holding the greatest entry below an internal entry: the rightmost
  // leaf under the child to its left.
  function automatic int pred_leaf(int unsigned vrf, logic family, order_key_t key);
    hem_root_t root = mirror_root(0, vrf, family);
    int unsigned stage = int'(root.stage);
    int unsigned ptr = int'(root.ptr);
    if (root.valid !== 1'b1) return -1;
    while (stage < LAST_STAGE) begin
      hem_node_t   node = mirror_node(0, family, stage, ptr);
      int unsigned rank = 0;
      for (int unsigned i = 0; i < int'(node.count); i++) begin
        if (entry_key(node, i) == key) begin
          return int'(edge_leaf(family, stage + 1, node.children[i], 1'b1));
        end
        if (entry_key(node, i) < key) rank = i + 1;
      end
      ptr   = int'(node.children[rank]);
      stage = stage + 1;
    end
    return -1;
  endfunction

  function automatic hem_entry_t found_entry(int unsigned vrf, logic family, order_key_t key);
    hem_root_t root = mirror_root(0, vrf, family);
    int unsigned stage = int'(root.stage);
    int unsigned ptr = int'(root.ptr);
    hem_entry_t none = '0;
    if (root.valid !== 1'b1) return none;
    forever begin
      hem_node_t   node = mirror_node(0, family, stage, ptr);
      int unsigned rank = 0;
      for (int unsigned i = 0; i < int'(node.count); i++) begin
        if (entry_key(node, i) == key) return node.entries[i];
        if (entry_key(node, i) < key) rank = i + 1;
      end
      if (stage >= LAST_STAGE) return none;
      ptr   = int'(node.children[rank]);
      stage = stage + 1;
    end
  endfunction

  function automatic void place(int unsigned vrf, logic family, route_key_t route,
                                output placement_t where);
    order_key_t start_key;
    order_key_t end_key;
    hem_entry_t entry;
    where.route = route;
    where.len = int'(route[LEN_W+127:128]);
    where.start = (family == FAM_V6) ? route[127:64] : 64'(route[127:96]);
    where.has_boundary = has_end(family, where.start, where.len);
    start_key = {where.start, CODE_W'(where.len)};
    end_key = {where.start + block_size(family, where.len), CODE_W'(0)};
    search_tree(vrf, family, start_key, where.start_search);
    where.start_internal = where.start_search.found_stage >= 0 &&
        where.start_search.found_stage < int'(LAST_STAGE);
    entry = found_entry(vrf, family, start_key);
    where.start_value_len = int'(entry.value.len);
    where.end_internal = 1'b0;
    where.end_count = 0;
    where.end_pred_leaf = -1;
    if (where.has_boundary) begin
      search_tree(vrf, family, end_key, where.end_search);
      where.end_internal = where.end_search.found_stage >= 0 &&
          where.end_search.found_stage < int'(LAST_STAGE);
      where.end_count = int'(found_entry(vrf, family, end_key).aux);
      where.end_pred_leaf = where.end_internal ? pred_leaf(vrf, family, end_key) : -1;
    end
  endfunction

  function automatic bit fits_case(placement_t where, internal_case_e c, int unsigned minimum);
    case (c)
      IC_REPLACE: return where.start_internal;
      IC_DEL_START_OWN:
      return where.start_internal && !where.end_internal && where.start_value_len == where.len;
      IC_DEL_START_OTHER:
      return where.start_internal && !where.end_internal && where.start_value_len != where.len;
      IC_DEL_BOUNDARY:
      return !where.start_internal && where.end_internal && where.end_count == 1 &&
          where.end_pred_leaf == where.start_search.leaf;
      IC_DEL_BOUNDARY_FAR:
      return !where.start_internal && where.end_internal && where.end_count == 1 &&
          where.end_pred_leaf != where.start_search.leaf;
      IC_DEL_BOUNDARY_KEPT:
      return !where.start_internal && where.end_internal && where.end_count > 1;
      IC_DEL_BOTH: return where.start_internal && where.end_internal;
      IC_DEL_TWO_LEAF:
      return where.has_boundary && !where.start_internal && !where.end_internal &&
          where.start_search.leaf >= 0 && where.end_search.leaf >= 0 &&
          where.start_search.leaf != where.end_search.leaf &&
          where.start_search.leaf_count == int'(minimum) &&
          where.end_search.leaf_count == int'(minimum) && where.end_count == 1;
      default: return 1'b0;
    endcase
  endfunction

  // Runs one command of the case on the first route that fits it.
  task automatic internal_case(logic family, int unsigned vrf, internal_case_e c,
                               ref tree_shape_t shape);
    hem_ref_table t = model.get_table(vrf, family);
    route_key_t routes[$] = t.route_list;
    int unsigned minimum = min_entries(CFG, family);
    string name = $sformatf("vrf %0d %s", vrf, family ? "IPv6" : "IPv4");
    routes.shuffle();

    // The insert takes the host route just below an internal boundary
    if (c == IC_SHARED_BOUNDARY) begin
      for (int unsigned s = first_stage(CFG, family); s < LAST_STAGE; s++) begin
        for (int n = 0; n < shape.ptrs[s].size(); n++) begin
          hem_node_t node = mirror_node(0, family, s, shape.ptrs[s][n]);
          for (int unsigned i = 0; i < int'(node.count); i++) begin
            tree_addr_t below = node.entries[i].addr - 1;
            if (node.entries[i].code != 0) continue;
            if (route_known(vrf, family, below, tree_bits(family))) continue;
            note($sformatf("%s: %s, boundary %s in stage %0d", name, internal_case_name(c),
                           key_text(family, entry_key(node, i)), s));
            strict_command(route_cmd(OP_INSERT, family, vrf, below, tree_bits(family), 20'h5B),
                           shape);
            if (last_ok()) internal_cases[family][c]++;
            return;
          end
        end
      end
      note($sformatf("%s: no internal boundary for %s", name, internal_case_name(c)));
      return;
    end

    foreach (routes[i]) begin
      placement_t where;
      hem_cmd_t   cmd;
      if (!is_tree_route(family, int'(routes[i][LEN_W+127:128]))) continue;
      place(vrf, family, routes[i], where);
      if (c == IC_INSERT_UNDER) begin
        // The shorter route starts at s and is not in the table yet, so its
        // start entry goes into a leaf beside the internal one.
        int unsigned shorter = where.len - 1;
        if (!where.start_internal || where.len < 2) continue;
        if ((where.start & (block_size(family, shorter) - 1)) != 0) continue;
        if (route_known(vrf, family, where.start, shorter)) continue;
        note($sformatf("%s: %s, route %h/%0d under %h/%0d, start in stage %0d", name,
                       internal_case_name(c), where.start, shorter, where.start, where.len,
                       where.start_search.found_stage));
        strict_command(route_cmd(OP_INSERT, family, vrf, where.start, shorter, 20'h3C3C3),
                       shape);
        if (last_ok()) internal_cases[family][c]++;
        // The new start entry takes its value from the internal entry, which
        // no lookup returns while the longer route stands.
        check_table(vrf, family);
        return;
      end
      if (!fits_case(where, c, minimum)) continue;
      if (c == IC_REPLACE) begin
        cmd = route_cmd(OP_INSERT, family, vrf, where.start, where.len,
                        t.routes[routes[i]] ^ 20'hA5A5A);
      end else begin
        cmd = route_cmd(OP_DELETE, family, vrf, where.start, where.len, 20'h0);
      end
      note($sformatf("%s: %s, route %h/%0d, start in stage %0d, boundary in stage %0d", name,
                     internal_case_name(c), where.start, where.len, where.start_search.found_stage,
                     where.end_search.found_stage));
      strict_command(cmd, shape);
      if (last_ok()) internal_cases[family][c]++;
      return;
    end
    note($sformatf("%s: no route fits %s", name, internal_case_name(c)));
  endtask

  // Both leaves fall under their minimum. The borrows and merges seen in
  // the leaves' stage tell how each was repaired.
  task automatic two_leaf_delete(hem_cmd_t cmd, ref tree_shape_t shape);
    int f = int'(cmd.family);
    int unsigned merges = ev_merge[f][LAST_STAGE];
    int unsigned borrows = ev_borrow_left[f][LAST_STAGE] + ev_borrow_right[f][LAST_STAGE];
    strict_command(cmd, shape);
    if (ev_merge[f][LAST_STAGE] != merges) two_leaf_merges[f]++;
    if (ev_borrow_left[f][LAST_STAGE] + ev_borrow_right[f][LAST_STAGE] != borrows) begin
      two_leaf_borrows[f]++;
    end
  endtask

  // Parent above the leaves and the child index of a leaf.
  function automatic bit leaf_parent(logic family, int unsigned leaf, tree_shape_t shape,
                                     output hem_node_t parent, output int unsigned index);
    for (int n = 0; n < shape.ptrs[LAST_PARENT].size(); n++) begin
      hem_node_t node = mirror_node(0, family, LAST_PARENT, shape.ptrs[LAST_PARENT][n]);
      for (int unsigned i = 0; i <= int'(node.count); i++) begin
        if (int'(node.children[i]) == int'(leaf)) begin
          parent = node;
          index  = i;
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  // A route over a separator of the leaves' parent, with its start leaf
  // set to its minimum so that the start pass leaves it short. It is built
  // in a tree of spaced routes, whose leaves always have room for fillers
  // and routes to take out. The start leaf is never a last child, so it
  // repairs with its right sibling, the boundary leaf. Held at the minimum,
  // that leaf merges with it. Held two over, it lends one entry and keeps
  // one to spare, so the boundary pass needs no repair and no leaf is
  // merged.
  task automatic two_leaf_built(logic family, int unsigned vrf, bit borrow, ref tree_shape_t shape);
    int unsigned minimum = min_entries(CFG, family);
    string       name = $sformatf("vrf %0d %s", vrf, family ? "IPv6" : "IPv4");
    string       repair = borrow ? "borrow" : "merge";
    bit          found = 1'b0;
    bit          ok = 1'b1;
    tree_addr_t  start;
    int unsigned len;
    order_key_t  keep[$];
    order_key_t  goal_keys[$];
    int unsigned goal_counts[$];
    placement_t  where;
    hem_node_t   parent;
    int unsigned index;
    int unsigned leaves;
    search_t     end_search;

    check_tree(vrf, family, shape);
    for (int n = 0; n < shape.ptrs[LAST_PARENT].size() && !found; n++) begin
      hem_node_t node = mirror_node(0, family, LAST_PARENT, shape.ptrs[LAST_PARENT][n]);
      for (int unsigned i = 0; i < int'(node.count) && !found; i++) begin
        hem_node_t left = leaf_node(family, node.children[i]);
        hem_node_t right = leaf_node(family, node.children[i+1]);
        if (int'(left.count) != int'(minimum) || int'(right.count) != int'(minimum)) continue;
        if (!span_route(vrf, family, entry_key(node, i), entry_key(left, 0),
                        entry_key(right, right.count - 1), start, len)) begin
          continue;
        end
        search_tree(vrf, family, {start + block_size(family, len), CODE_W'(0)}, end_search);
        if (end_search.found_stage >= 0) continue;
        found = 1'b1;
      end
    end
    if (!found) begin
      fail($sformatf("%s: no separator above the leaves fits a two-leaf delete by %s", name,
                     repair));
      return;
    end

    strict_command(route_cmd(OP_INSERT, family, vrf, start, len, 20'h6C000 + 20'(len)), shape);
    if (!last_ok()) return;
    place(vrf, family, {LEN_W'(len), tree_to_addr(family, start)}, where);
    keep = '{{start, CODE_W'(len)}, {start + block_size(family, len), CODE_W'(0)}};
    goal_keys.push_back(keep[1]);
    goal_counts.push_back(borrow ? minimum + 2 : minimum);
    goal_keys.push_back(keep[0]);
    goal_counts.push_back(minimum);

    // Leaf counts, set in order
    foreach (goal_keys[i]) begin
      if (ok) set_leaf(vrf, family, goal_keys[i], goal_counts[i], keep, shape, ok);
    end

    place(vrf, family, where.route, where);
    // The boundary leaf of a borrow holds two over the minimum, which the
    // two-leaf case of fits_case does not take.
    if (!ok || !where.has_boundary || where.start_internal || where.end_internal ||
        where.start_search.leaf < 0 || where.start_search.leaf == where.end_search.leaf ||
        where.start_search.leaf_count != int'(minimum) || where.end_count != 1 ||
        !leaf_parent(family, where.start_search.leaf, shape, parent, index) ||
        index >= int'(parent.count) ||
        int'(where.end_search.leaf_count) != int'(goal_counts[0]) ||
        int'(parent.children[index+1]) != where.end_search.leaf) begin
      fail($sformatf("%s: set-up for a two-leaf delete by %s missed, route %h/%0d: %s", name,
                     repair, where.start, where.len, ok ? $sformatf(
                     "leaves %0d and %0d hold %0d and %0d entries, child %0d of %0d",
                     where.start_search.leaf, where.end_search.leaf, where.start_search.leaf_count,
                     where.end_search.leaf_count, index, parent.count) : "leaf counts not set"));
      return;
    end

    note($sformatf("%s: %s repaired by %s, route %h/%0d", name, internal_case_name(
                   IC_DEL_TWO_LEAF), repair, where.start, where.len));
    leaves = shape.nodes[LAST_STAGE].size();
    two_leaf_delete(route_cmd(OP_DELETE, family, vrf, where.start, where.len, 20'h0), shape);
    if (!last_ok()) return;
    internal_cases[family][IC_DEL_TWO_LEAF]++;
    if (shape.nodes[LAST_STAGE].size() != (borrow ? leaves : leaves - 1)) begin
      fail($sformatf("%s: %0d leaves before and %0d after a two-leaf delete repaired by %s", name,
                     leaves, shape.nodes[LAST_STAGE].size(), repair));
    end else begin
      pass();
    end
  endtask

  task automatic internal_family(logic family, int unsigned vrf, int unsigned levels);
    tree_shape_t shape;
    tree_shape_t spaced_shape;
    int unsigned spaced_vrf = vrf + 2;
    grouped_build(family, vrf, levels, 4, shape);
    grow_to(family, spaced_vrf, LAST_PARENT, 6, 1'b0, spaced_shape);
    quiet_sweep('{vrf, spaced_vrf}, 8);
    for (int round = 0; round < 2; round++) begin
      for (int c = 0; c < IC_COUNT; c++) begin
        // The shorter route goes in only in the second round, after every
        // other case, so that no earlier case picks its route from a
        // changed table.
        if (c == IC_INSERT_UNDER && round == 0) continue;
        if (c == IC_DEL_TWO_LEAF) two_leaf_built(family, spaced_vrf, round == 1, spaced_shape);
        else internal_case(family, vrf, internal_case_e'(c), shape);
      end
      quiet_sweep('{vrf, spaced_vrf}, 8);
    end
    check_words($sformatf("after the internal-entry commands of vrf %0d", vrf));
  endtask

  task automatic test_tree_internal();
    int unsigned levels[2] = '{3, 4};
    void'($value$plusargs("LEVELS_V4=%d", levels[0]));
    void'($value$plusargs("LEVELS_V6=%d", levels[1]));
    start_test();
    tree_test_defaults();
    gen.traffic_vrfs = '{31, 32, 33, 34};
    traffic_on = 1'b1;
    for (int f = 0; f < 2; f++) internal_family(1'(f), 31 + f, levels[f]);
    traffic_on = 1'b0;
    wait_lookups();
    for (int f = 0; f < 2; f++) begin
      string name = (f != 0) ? "IPv6" : "IPv4";
      for (int c = 0; c < IC_COUNT; c++) begin
        $display("CASES %s %s: %0d", name, internal_case_name(internal_case_e'(c)),
                 internal_cases[f][c]);
        // Refused deletes are left to chance by the grouped table
        if (c != IC_DEL_BOTH && c != IC_DEL_BOUNDARY_FAR && c != IC_INSERT_UNDER) begin
          expect_cover($sformatf("%s %s", name, internal_case_name(internal_case_e'(c))),
                       internal_cases[f][c]);
        end
      end
      $display("CASES %s two-leaf deletes repaired by merge %0d, by borrow %0d", name,
               two_leaf_merges[f], two_leaf_borrows[f]);
      expect_cover($sformatf("%s two-leaf delete repaired by a merge", name), two_leaf_merges[f]);
      expect_cover($sformatf("%s two-leaf delete repaired by a borrow", name), two_leaf_borrows[f]);
    end
  endtask

  // ECC DURING COMMANDS
  // A leaf in the middle of a covering route's range is planted with two
  // flipped bits in both replicas. A command whose own searches read that
  // leaf stops before writing (ECC error). A command whose range walk meets
  // it after its first write ends partly applied. Either way the VRF is
  // faulted and the interrupt raised. Lookups that read the leaf answer
  // error, and every other key of the VRF gives its answer from before or
  // after the partial command.
  localparam int unsigned FAULT_VRF_REG = 'h074;
  localparam int unsigned FAULT_STATUS_REG = 'h078;
  localparam int unsigned FAULT_LAST_REG = 'h07C;
  localparam logic [31:0] FAULT_IRQ_BIT = 32'h40;

  typedef struct {
    int unsigned vrf;
    logic        family;
    bit          has_cmd;
    hem_cmd_t    cmd;      // partly applied
    int unsigned ptr;      // leaf with flips
  } damaged_t;

  localparam answer_t DAMAGED_ANSWER = '{status: RSP_ERROR, length: '0, next_hop: '0};

  damaged_t        damaged[$];
  longint unsigned damaged_upto[LANES] = '{0, 0};

  always @(posedge clk) begin
    for (int l = 0; l < LANES; l++) begin
      for (int i = 0; i < expected[l].size(); i++) begin
        automatic hem_ref_lookup lookup = expected[l][i];
        if (lookup.accept_cycle <= damaged_upto[l]) continue;
        damaged_upto[l] = lookup.accept_cycle;
        foreach (damaged[d]) begin
          automatic hem_cmd_t pending[$];
          if (lookup.req.vrf != damaged[d].vrf || lookup.req.family != damaged[d].family) continue;
          if (path_reads(lookup.req, LAST_STAGE, damaged[d].ptr)) begin
            lookup.answers.delete();
            lookup.answers.push_back(DAMAGED_ANSWER);
          end else if (damaged[d].has_cmd) begin
            pending.push_back(damaged[d].cmd);
            model.answer_set(int'(lookup.req.vrf), lookup.req.family, lookup.req.key, pending,
                             lookup.answers);
          end
        end
      end
    end
  end

  task automatic fault_expect(int unsigned vrf, bit faulted, int unsigned count, string when);
    logic [31:0] data;
    reg_write(FAULT_VRF_REG, vrf);
    reg_read(FAULT_STATUS_REG, data);
    if (data[0] != faulted || data[28:16] != 13'(count)) begin
      fail($sformatf("%s: FAULT_STATUS 0x%08h for vrf %0d, expected flag %0d and %0d faulted",
                     when, data, vrf, faulted, count));
    end else begin
      pass();
    end
    if (faulted) begin
      reg_read(FAULT_LAST_REG, data);
      if (data != {1'b1, 19'd0, 12'(vrf)}) begin
        fail($sformatf("%s: FAULT_LAST 0x%08h, expected vrf %0d", when, data, vrf));
      end else begin
        pass();
      end
    end
  endtask

  task automatic fault_irq_expect(bit set, string when);
    logic [31:0] data;
    reg_read(REG_IRQ_STATUS, data);
    if ((data[6] != set) || (irq != set)) begin
      fail($sformatf("%s: IRQ_STATUS 0x%08h and irq_o %0b, FAULT expected %0d", when, data, irq,
                     set));
    end else begin
      pass();
    end
    reg_write(REG_IRQ_STATUS, FAULT_IRQ_BIT);
  endtask

  task automatic fault_clear(int unsigned vrf);
    reg_write(FAULT_VRF_REG, vrf);
    reg_write(FAULT_STATUS_REG, 32'h1);
  endtask

  // ADJACENT TABLE
  // One route per unit at the unit's own length, so that each route's
  // boundary shares its address with the next route's start. Grown in
  // address order, the boundaries moved up land on units in steps of four
  // (IPv4) or two (IPv6), so unit 64 ends up in an internal node and a
  // covering route over units 0 to 63 is one the engine walks.
  localparam int unsigned COVER_UNITS = 64;
  localparam int unsigned ADJACENT_ROUTES = 96;

  function automatic int unsigned cover_len(logic family);
    return block_len(family) - 6;
  endfunction

  task automatic adjacent_table(logic family, int unsigned vrf, ref tree_shape_t shape);
    check_tree(vrf, family, shape);
    for (int unsigned u = 0; u < ADJACENT_ROUTES; u++) begin
      strict_command(route_cmd(OP_INSERT, family, vrf, unit_addr(family, u), block_len(family),
                               20'(u + 1)), shape);
    end
  endtask

  // Whether the covering route's boundary sits in an internal node and its
  // start entry in a leaf.
  function automatic bit cover_ready(logic family, int unsigned vrf);
    search_t start_search;
    search_t end_search;
    search_tree(vrf, family, {unit_addr(family, 0), CODE_W'(cover_len(family))}, start_search);
    search_tree(vrf, family, {unit_addr(family, COVER_UNITS), CODE_W'(0)}, end_search);
    return start_search.leaf >= 0 && end_search.found_stage >= 0 &&
        end_search.found_stage < int'(LAST_STAGE);
  endfunction

  // Plants flips in both replicas of the leaf that holds the start of the
  // given unit's route, through a small route added to that leaf.
  task automatic plant_leaf(logic family, int unsigned vrf, int unsigned unit, output bit planted,
                            ref tree_shape_t shape);
    search_t     found;
    hem_node_t   leaf;
    tree_addr_t  start;
    int unsigned len;
    int unsigned hits_before;
    planted = 1'b0;
    search_tree(vrf, family, {unit_addr(family, unit), CODE_W'(block_len(family))}, found);
    if (found.leaf < 0) begin
      fail($sformatf("vrf %0d: the route of unit %0d starts above the leaves", vrf, unit));
      return;
    end
    leaf = leaf_node(family, found.leaf);
    if (!pick_filler(vrf, family, leaf, 2, start, len)) begin
      fail($sformatf("vrf %0d: no room in the leaf of unit %0d", vrf, unit));
      return;
    end
    hits_before = tb_hem_top.inject_hits;
    inject_arm(tb_hem_top.TARGET_NODE, tb_hem_top.BOTH_LANES, LAST_STAGE, int'(family), 1'b1, 0, 2);
    strict_command(route_cmd(OP_INSERT, family, vrf, start, len, 20'h0F11), shape);
    tb_hem_top.inject.armed = 1'b0;
    search_tree(vrf, family, {start, CODE_W'(len)}, found);
    if (tb_hem_top.inject_hits == hits_before || found.leaf != int'(tb_hem_top.inject_hit_address))
    begin
      fail($sformatf("vrf %0d: flips landed in word %0d, the route's leaf is %0d", vrf,
                     tb_hem_top.inject_hit_address, found.leaf));
      return;
    end
    damaged.push_back('{vrf: vrf, family: family, has_cmd: 1'b0, cmd: '0, ptr: found.leaf});
    note($sformatf("vrf %0d: leaf %0d holds flips in both replicas", vrf, found.leaf));
    planted = 1'b1;
  endtask

  // The count of faulted VRFs is taken before each case, so that one case's
  // miss does not spread to the next.
  task automatic fault_count(output int unsigned count);
    logic [31:0] data;
    reg_read(FAULT_STATUS_REG, data);
    count = int'(data[28:16]);
  endtask

  task automatic ecc_case(hem_cmd_t cmd, int status, bit newly, string what);
    tree_shape_t shape;
    int unsigned faulted;
    fault_count(faulted);
    expect_status(cmd, status);
    submit(CASE_PART, cmd);
    wait_stored(CASE_PART);

    // The testbench copy holds the words as written, so the tree can still
    // be checked against the model when nothing was written
    if (status == ST_ECC_ERROR) check_tree(cmd.vrf, cmd.family, shape);
    if (status == ST_PARTIAL) begin
      foreach (damaged[d]) begin
        if (damaged[d].vrf == cmd.vrf && damaged[d].family == cmd.family) begin
          damaged[d].has_cmd = 1'b1;
          damaged[d].cmd = cmd;
        end
      end
    end
    fault_expect(cmd.vrf, 1'b1, faulted + int'(newly), what);
    fault_irq_expect(newly, what);
    quiet_sweep('{cmd.vrf}, 8);
  endtask

  task automatic ecc_family(logic family, int unsigned first_vrf);
    tree_shape_t shape;
    int unsigned faulted;
    bit          planted;
    hem_cmd_t    cmd;
    int unsigned vrf = first_vrf;
    int unsigned middle = COVER_UNITS / 2;
    string       name = family ? "IPv6" : "IPv4";

    // Covering route in place, then a damaged leaf under it
    adjacent_table(family, vrf, shape);
    if (!cover_ready(family, vrf)) begin
      fail($sformatf("vrf %0d %s: unit %0d is not held in an internal node", vrf, name,
                     COVER_UNITS));
      return;
    end
    strict_command(route_cmd(OP_INSERT, family, vrf, unit_addr(family, 0), cover_len(family),
                             20'h0C0E0), shape);
    plant_leaf(family, vrf, middle, planted, shape);
    if (!planted) return;

    // Searched into the damaged leaf: nothing written
    cmd = route_cmd(OP_DELETE, family, vrf, unit_addr(family, middle), block_len(family), 20'h0);
    ecc_case(cmd, ST_ECC_ERROR, 1'b1, "delete searched into a damaged leaf");
    cmd = route_cmd(OP_INSERT, family, vrf, unit_addr(family, middle), block_len(family) + 1,
                    20'h1);
    ecc_case(cmd, ST_ECC_ERROR, 1'b0, "insert into a faulted VRF");
    fault_count(faulted);
    fault_clear(vrf);
    fault_expect(vrf, 1'b0, (faulted == 0) ? 0 : faulted - 1, "flag cleared");
    fault_irq_expect(1'b0, "flag cleared");

    // Delete of the covering route: the walk rewrites the covering value of
    // every route under it from the first leaf on, then meets the leaf
    cmd = route_cmd(OP_DELETE, family, vrf, unit_addr(family, 0), cover_len(family), 20'h0);
    ecc_case(cmd, ST_PARTIAL, 1'b1, "delete whose walk meets a damaged leaf");

    // Insert of the covering route: its start entry is written first, then
    // the walk meets the leaf
    vrf = first_vrf + 1;
    adjacent_table(family, vrf, shape);
    if (!cover_ready(family, vrf)) begin
      fail($sformatf("vrf %0d %s: unit %0d is not held in an internal node", vrf, name,
                     COVER_UNITS));
      return;
    end
    plant_leaf(family, vrf, middle, planted, shape);
    if (!planted) return;
    cmd = route_cmd(OP_INSERT, family, vrf, unit_addr(family, 0), cover_len(family), 20'h0C0E1);
    ecc_case(cmd, ST_PARTIAL, 1'b1, "insert whose walk meets a damaged leaf");
  endtask

  task automatic test_tree_ecc_partial();
    start_test();
    tree_test_defaults();
    damaged.delete();
    ecc_setup();
    reg_write(REG_IRQ_ENABLE, FAULT_IRQ_BIT);
    fault_expect(40, 1'b0, 0, "after init");
    ecc_family(FAM_V4, 40);
    ecc_family(FAM_V6, 42);
    damaged.delete();
    if (tb_hem_top.special_status.num() != 0) begin
      fail($sformatf("%0d predicted completions never seen", tb_hem_top.special_status.num()));
    end
  endtask

  // DISPATCH
  initial
    forever begin
      wait (test_go == TREE_TEST_BASE + 5);
      test_tree_two_leaf();
      test_go = 0;
    end

  initial
    forever begin
      wait (test_go == TREE_TEST_BASE + 6);
      test_tree_shared_parent();
      test_go = 0;
    end

  initial
    forever begin
      wait (test_go == TREE_TEST_BASE + 7);
      test_tree_internal();
      test_go = 0;
    end

  initial
    forever begin
      wait (test_go == TREE_TEST_BASE + 8);
      test_tree_ecc_partial();
      test_go = 0;
    end
