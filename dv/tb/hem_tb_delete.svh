  // DELETE PLACEMENT
  // Where a delete's entries sit before it runs, read from the testbench
  // copy of the tree, and how many entries each leaf it touches gives up.
  // The specification's repair rule then tells whether an under-full leaf
  // borrows or merges. Expected answers still come from the model.
  typedef struct {
    int          stage;        // stage holding the key, -1 when absent
    int          node_ptr;     // node holding the key
    int          leaf;         // leaf reached, going right of an equal key
    hem_node_t   leaf_node;
    int          index;        // index of the key in the leaf, -1 when not there
    int          parent;       // pointer of the leaf's parent, -1 for a root leaf
    int          child;        // index of the leaf under its parent
    hem_node_t   parent_node;
    bit          has_low;      // bounds of the leaf from the path
    order_key_t  low;
    bit          has_high;
    order_key_t  high;
    order_key_t  path[$];      // internal entries passed
  } locate_t;

  function automatic void locate(int unsigned vrf, logic family, order_key_t key,
                                 output locate_t at);
    hem_root_t   root = mirror_root(0, vrf, family);
    int unsigned stage;
    int unsigned ptr;
    at.stage = -1;
    at.node_ptr = -1;
    at.leaf = -1;
    at.leaf_node = '0;
    at.index = -1;
    at.parent = -1;
    at.child = -1;
    at.parent_node = '0;
    at.has_low = 1'b0;
    at.low = '0;
    at.has_high = 1'b0;
    at.high = '0;
    at.path.delete();
    if (root.valid !== 1'b1) return;
    stage = int'(root.stage);
    ptr   = int'(root.ptr);
    forever begin
      hem_node_t   node = mirror_node(0, family, stage, ptr);
      int unsigned rank = 0;
      if ($isunknown(node.count)) return;
      for (int unsigned i = 0; i < int'(node.count) && i < MAX_ENTRIES; i++) begin
        order_key_t here = entry_key(node, i);
        if (here == key) begin
          at.stage = int'(stage);
          at.node_ptr = int'(ptr);
          if (stage == LAST_STAGE) at.index = int'(i);
        end
        if (stage != LAST_STAGE) at.path.push_back(here);
        if (here <= key) rank = i + 1;
      end
      if (stage >= LAST_STAGE) begin
        at.leaf = int'(ptr);
        at.leaf_node = node;
        return;
      end
      if (rank > 0) begin
        at.has_low = 1'b1;
        at.low = entry_key(node, rank - 1);
      end
      if (rank < int'(node.count)) begin
        at.has_high = 1'b1;
        at.high = entry_key(node, rank);
      end
      if (stage == LAST_PARENT) begin
        at.parent = int'(ptr);
        at.child = int'(rank);
        at.parent_node = node;
      end
      ptr   = int'(node.children[rank]);
      stage = stage + 1;
    end
  endfunction

  function automatic int leaf_count_of(logic family, int ptr);
    if (ptr < 0) return -1;
    return int'(leaf_node(family, ptr).count);
  endfunction

  // Left and right siblings of the leaf reached, -1 when there is none.
  function automatic int sibling_ptr(locate_t at, bit right);
    if (at.parent < 0) return -1;
    if (!right && at.child == 0) return -1;
    if (right && at.child >= int'(at.parent_node.count)) return -1;
    return int'(at.parent_node.children[right ? at.child + 1 : at.child - 1]);
  endfunction

  typedef struct {
    tree_addr_t  start;
    int unsigned len;
    bit          has_boundary;
    order_key_t  start_key;
    order_key_t  end_key;
    locate_t     at_start;
    locate_t     at_end;
    bit          start_internal;
    bit          end_internal;
    int unsigned end_count;     // routes ending at the boundary
    bit          end_on_path;   // boundary in a node the start entry's search passes
    bit          pred_in_leaf;  // predecessor of a lone internal boundary is the start leaf's last
    int unsigned start_loss;    // entries the start entry's leaf gives up
    int unsigned end_loss;      // entries the boundary's leaf gives up, when another leaf
  } del_shape_t;

  function automatic void delete_shape(int unsigned vrf, logic family, tree_addr_t start,
                                       int unsigned len, output del_shape_t d);
    d.start = start;
    d.len = len;
    d.has_boundary = has_end(family, start, len);
    d.start_key = {start, CODE_W'(len)};
    d.end_key = {start + block_size(family, len), CODE_W'(0)};
    locate(vrf, family, d.start_key, d.at_start);
    d.start_internal = d.at_start.stage >= 0 && d.at_start.stage < int'(LAST_STAGE);
    d.end_internal = 1'b0;
    d.end_count = 0;
    d.end_on_path = 1'b0;
    d.pred_in_leaf = 1'b0;
    d.start_loss = 1;
    d.end_loss = 0;
    d.at_end.leaf = -1;
    if (!d.has_boundary) return;

    locate(vrf, family, d.end_key, d.at_end);
    d.end_internal = d.at_end.stage >= 0 && d.at_end.stage < int'(LAST_STAGE);
    d.end_count = int'(found_entry(vrf, family, d.end_key).aux);
    foreach (d.at_start.path[i]) if (d.at_start.path[i] == d.end_key) d.end_on_path = 1'b1;

    // Predecessor of a lone internal boundary after the delete
    if (d.end_internal && d.end_count == 1) begin
      hem_root_t   root = mirror_root(0, vrf, family);
      hem_node_t   leaf = d.at_start.leaf_node;
      order_key_t  predecessor = '0;
      order_key_t  leaf_last = '0;
      bit          leaf_left = 1'b0;
      for (int unsigned i = 0; i < int'(leaf.count) && i < MAX_ENTRIES; i++) begin
        order_key_t here = entry_key(leaf, i);
        if (here == d.start_key) continue;
        if (d.start_internal && i == 0) continue;
        leaf_last = here;
        leaf_left = 1'b1;
      end
      if (leaf_left && greatest_below(
              family, int'(root.stage), int'(root.ptr), d.end_key, d.start_key, predecessor
          )) begin
        d.pred_in_leaf = predecessor == leaf_last;
      end
    end

    // A lone boundary leaves its leaf, or takes its predecessor up
    if (d.end_count == 1) begin
      if ((d.end_internal && d.pred_in_leaf) || d.at_end.leaf == d.at_start.leaf) d.start_loss++;
      else if (!d.end_internal) d.end_loss = 1;
    end
  endfunction

  function automatic bit leaf_under(logic family, locate_t at, int unsigned loss);
    if (at.parent < 0) return 1'b0;
    return int'(at.leaf_node.count) - int'(loss) < int'(min_entries(CFG, family));
  endfunction

  // Side of the sibling that repairs an under-full leaf by the
  // specification's rule: the right one, or the left one for a last child.
  function automatic bit leaf_takes_right(locate_t at);
    return at.child < int'(at.parent_node.count);
  endfunction

  // Repair of an under-full leaf by the specification's rule: the right
  // sibling, or the left one for a last child; a borrow when the two
  // hold at least twice the minimum after the delete, else a merge.
  typedef enum int unsigned {
    FATE_KEPT,
    FATE_BORROW_LEFT,
    FATE_BORROW_RIGHT,
    FATE_MERGE_LEFT,
    FATE_MERGE_RIGHT
  } leaf_fate_e;

  function automatic leaf_fate_e leaf_fate(logic family, locate_t at, int unsigned loss,
                                           int other_leaf, int unsigned other_loss);
    int sibling;
    int sibling_after;
    bit right;
    int unsigned minimum = min_entries(CFG, family);
    if (!leaf_under(family, at, loss)) return FATE_KEPT;
    right = leaf_takes_right(at);
    sibling = sibling_ptr(at, right);
    sibling_after = leaf_count_of(family, sibling) - ((sibling == other_leaf) ? int'(other_loss) : 0);
    if (int'(at.leaf_node.count) - int'(loss) + sibling_after >= int'(2 * minimum)) begin
      return right ? FATE_BORROW_RIGHT : FATE_BORROW_LEFT;
    end
    return right ? FATE_MERGE_RIGHT : FATE_MERGE_LEFT;
  endfunction

  function automatic string fate_name(leaf_fate_e fate);
    case (fate)
      FATE_KEPT: return "kept";
      FATE_BORROW_LEFT: return "borrow from the left";
      FATE_BORROW_RIGHT: return "borrow from the right";
      FATE_MERGE_LEFT: return "merge with the left";
      FATE_MERGE_RIGHT: return "merge with the right";
      default: return "none";
    endcase
  endfunction

  function automatic string shape_text(logic family, del_shape_t d);
    return $sformatf(
        "start %s in stage %0d leaf %0d (%0d entries, loses %0d), boundary %s in stage %0d leaf %0d (%0d entries, loses %0d, count %0d%s)",
        key_text(
            family, d.start_key
        ),
        d.at_start.stage,
        d.at_start.leaf,
        d.at_start.leaf_node.count,
        d.start_loss,
        key_text(
            family, d.end_key
        ),
        d.at_end.stage,
        d.at_end.leaf,
        d.at_end.leaf_node.count,
        d.end_loss,
        d.end_count,
        d.end_on_path ? ", on the start path" : ""
    );
  endfunction

  // ROUTES OF A TABLE
  function automatic tree_addr_t route_start(logic family, route_key_t route);
    return (family == FAM_V6) ? route[127:64] : 64'(route[127:96]);
  endfunction

  function automatic int unsigned route_length(route_key_t route);
    return int'(route[LEN_W+127:128]);
  endfunction

  function automatic bit kept_key(order_key_t key, order_key_t keep[$]);
    foreach (keep[i]) if (keep[i] == key) return 1'b1;
    return 1'b0;
  endfunction

  // FILLERS
  // A filler is a route strictly inside a gap between two neighbouring
  // entries, so it adds two entries to the node that holds the gap and
  // spans no other entry. A host route just below a boundary shares that
  // boundary and adds one entry.
  function automatic tree_addr_t top_addr(logic family);
    return (family == FAM_V6) ? '1 : 64'hFFFF_FFFF;
  endfunction

  // Fillers are routes of two addresses packed at one end of their gap, so
  // that many fit between two neighbouring routes and a host route can
  // still share a filler's boundary. Fillers below an entry being pushed up
  // pack at the low end of their gap and fillers above it at the high end,
  // which keeps the addresses next to the entry free for later fillers.
  function automatic bit gap_route(logic family, tree_addr_t low, tree_addr_t high, bit high_end,
                                   output tree_addr_t start, output int unsigned len);
    len   = tree_bits(family) - 1;
    start = high_end ? ((high - 3) & ~tree_addr_t'(1)) : ((low + 2) & ~tree_addr_t'(1));
    return high > low + 4 && start > low && start + 2 < high;
  endfunction

  // Gap g of the leaf reached: below entry g, the last gap above every
  // entry. Its bounds come from the path at the leaf's edges.
  function automatic void leaf_gap(logic family, locate_t at, int unsigned g, output tree_addr_t low,
                                   output tree_addr_t high);
    int unsigned n = int'(at.leaf_node.count);
    if (g == 0) low = at.has_low ? key_addr(at.low) : '0;
    else low = at.leaf_node.entries[g-1].addr;
    if (g >= n) high = at.has_high ? key_addr(at.high) : top_addr(family);
    else high = at.leaf_node.entries[g].addr;
  endfunction

  // A two-entry filler in a gap of the leaf between gaps first and last.
  function automatic bit pair_filler(int unsigned vrf, logic family, locate_t at, int first,
                                     int last, bit high_end, output tree_addr_t start,
                                     output int unsigned len);
    int unsigned gaps[$];
    for (int g = first; g <= last; g++) if (g >= 0 && g <= int'(at.leaf_node.count)) gaps.push_back(g);
    gaps.shuffle();
    foreach (gaps[k]) begin
      tree_addr_t low;
      tree_addr_t high;
      leaf_gap(family, at, gaps[k], low, high);
      if (!gap_route(family, low, high, high_end, start, len)) continue;
      if (route_known(vrf, family, start, len)) continue;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // A one-entry filler: a host route below a boundary of the leaf with
  // index in [first, last], or below the leaf's upper bound.
  function automatic bit host_filler(int unsigned vrf, logic family, locate_t at, int first,
                                     int last, order_key_t keep[$], output tree_addr_t start,
                                     output int unsigned len);
    int unsigned n = int'(at.leaf_node.count);
    len = tree_bits(family);
    for (int g = first; g <= last; g++) begin
      order_key_t boundary;
      tree_addr_t low;
      tree_addr_t high;
      if (g < 0 || g > int'(n)) continue;
      if (g == int'(n)) begin
        if (!at.has_high) continue;
        boundary = at.high;
      end else begin
        boundary = entry_key(at.leaf_node, g);
      end
      if (key_code(boundary) != 0 || kept_key(boundary, keep)) continue;
      leaf_gap(family, at, g, low, high);
      start = key_addr(boundary) - 1;
      if (start <= low) continue;
      if (route_known(vrf, family, start, len)) continue;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  int unsigned filler_seq = 0;

  task automatic filler_insert(int unsigned vrf, logic family, tree_addr_t start, int unsigned len,
                               ref tree_shape_t shape);
    filler_seq++;
    strict_command(route_cmd(OP_INSERT, family, vrf, start, len, 20'(20'h30000 + filler_seq)),
                   shape);
  endtask

  // Raises the leaf that a key is searched into to the given count.
  task automatic raise_leaf(int unsigned vrf, logic family, order_key_t probe, int unsigned target,
                            order_key_t keep[$], ref tree_shape_t shape, output bit ok);
    ok = 1'b0;
    for (int round = 0; round < 20; round++) begin
      locate_t     at;
      tree_addr_t  start;
      int unsigned len;
      int unsigned n;
      locate(vrf, family, probe, at);
      if (at.leaf < 0 || (at.stage >= 0 && at.stage < int'(LAST_STAGE))) return;
      n = int'(at.leaf_node.count);
      if (n >= target) begin
        ok = 1'b1;
        return;
      end
      if (target - n >= 2 && pair_filler(vrf, family, at, 0, n, 1'b0, start, len)) begin
        filler_insert(vrf, family, start, len, shape);
      end else if (host_filler(vrf, family, at, 0, n, keep, start, len)) begin
        filler_insert(vrf, family, start, len, shape);
      end else if (n + 2 <= max_entries(CFG, family) &&
                   pair_filler(vrf, family, at, 0, n, 1'b0, start, len)) begin
        filler_insert(vrf, family, start, len, shape);
      end else begin
        return;
      end
      if (!last_ok()) return;
    end
  endtask

  // Takes one entry out of the leaf that a key is searched into: a route
  // of the leaf whose boundary is shared elsewhere goes, or a host route is
  // added and a route with both entries in the leaf goes.
  task automatic trim_leaf(int unsigned vrf, logic family, order_key_t probe, order_key_t keep[$],
                           ref tree_shape_t shape, output bit ok);
    hem_ref_table t = model.get_table(vrf, family);
    route_key_t   routes[$] = t.route_list;
    locate_t      at;
    int           pair = -1;
    ok = 1'b0;
    locate(vrf, family, probe, at);
    if (at.leaf < 0) return;
    routes.shuffle();
    foreach (routes[r]) begin
      del_shape_t d;
      if (!is_tree_route(family, route_length(routes[r]))) continue;
      delete_shape(vrf, family, route_start(family, routes[r]), route_length(routes[r]), d);
      if (kept_key(d.start_key, keep) || kept_key(d.end_key, keep)) continue;
      if (d.at_start.stage != int'(LAST_STAGE) || d.at_start.leaf != at.leaf) continue;
      if (d.has_boundary && d.end_count > 1) begin
        strict_command(route_cmd(OP_DELETE, family, vrf, d.start, d.len, 20'h0), shape);
        ok = last_ok();
        return;
      end
      if (pair < 0 && d.has_boundary && d.end_count == 1 && d.at_end.stage == int'(LAST_STAGE) &&
          d.at_end.leaf == at.leaf) begin
        pair = r;
      end
    end
    if (pair >= 0) begin
      del_shape_t  d;
      tree_addr_t  start;
      int unsigned len;
      order_key_t  held[$] = keep;
      delete_shape(vrf, family, route_start(family, routes[pair]), route_length(routes[pair]), d);
      held.push_back(d.end_key);
      if (!host_filler(vrf, family, at, 0, int'(at.leaf_node.count), held, start, len)) return;
      filler_insert(vrf, family, start, len, shape);
      if (!last_ok()) return;
      strict_command(route_cmd(OP_DELETE, family, vrf, d.start, d.len, 20'h0), shape);
      ok = last_ok();
    end
  endtask

  bit trace_delete = 1'b0;  // +TRACE_DELETE prints the set-up steps

  // PUSHING AN ENTRY UP
  // A split of F entries keeps floor((F - 1) / 2) on the left and moves the
  // next one up, and a split of F + 1 keeps floor(F / 2). Fillers are put
  // below the entry until it sits at that place and above it until the leaf
  // overflows, so that the entry moves into the parent. A host filler above
  // fixes the parity of the entries above it. A leaf too full for fillers
  // below is split first, which leaves the entry in a smaller left half.
  task automatic push_up(int unsigned vrf, logic family, order_key_t key, order_key_t keep[$],
                         ref tree_shape_t shape, output bit ok);
    int unsigned fan = max_entries(CFG, family) + 1;
    int unsigned middle = (fan - 1) / 2;
    ok = 1'b0;
    for (int round = 0; round < 60; round++) begin
      locate_t     at;
      tree_addr_t  start;
      int unsigned len;
      int unsigned n;
      int unsigned i;
      int unsigned above;
      bit          placed = 1'b0;
      locate(vrf, family, key, at);
      if (at.stage < 0) begin
        fail($sformatf("push up: %s is not in the tree", key_text(family, key)));
        return;
      end
      if (at.stage < int'(LAST_STAGE)) begin
        ok = 1'b1;
        return;
      end
      n = int'(at.leaf_node.count);
      i = int'(at.index);
      above = n - 1 - i;
      if (trace_delete) begin
        note($sformatf("push up %s: leaf %0d, index %0d of %0d", key_text(family, key), at.leaf, i,
                       n));
      end
      if (i < middle && n + 2 < fan) begin
        placed = pair_filler(vrf, family, at, 0, i, 1'b0, start, len);
      end else if (i <= middle + 1 && above % 2 == 1) begin
        placed = host_filler(vrf, family, at, i + 1, n, keep, start, len);
      end
      if (!placed) placed = pair_filler(vrf, family, at, i + 1, n, 1'b1, start, len);
      if (!placed) placed = pair_filler(vrf, family, at, 0, i, 1'b0, start, len);
      if (!placed) begin
        note($sformatf("push up: no gap left in the leaf of %s", key_text(family, key)));
        return;
      end
      filler_insert(vrf, family, start, len, shape);
      if (!last_ok()) return;
    end
    note($sformatf("push up: %s still in a leaf after 60 fillers", key_text(family, key)));
  endtask
