  // TREE VIEW
  // The level memories and the root table keep a testbench copy of every
  // word written, indexed by pointer. The checker walks one VRF's tree in
  // both replicas and checks the B-tree invariants. It predicts nothing:
  // answers still come from the model.
  localparam int unsigned LAST_STAGE = CFG.stages - 1;

  typedef logic [ADDR_W+CODE_W-1:0] order_key_t;  // {addr, code}

  typedef struct {
    int unsigned count;
    order_key_t  first;
    order_key_t  last;
  } shape_node_t;

  typedef struct {
    bit          valid;
    int          root_stage;
    int unsigned entries;
    shape_node_t nodes[MAX_STAGES][$];  // in key order, per stage
    int unsigned ptrs[MAX_STAGES][$];
  } tree_shape_t;

  // Every node write of every level memory is copied here as the memory
  // takes it, so the walk reads testbench arrays instead of reaching into
  // the hierarchy at each call.
  hem_node_t tree_copy[2][2][MAX_STAGES][int];

  for (genvar l = 0; l < 2; l++) begin : g_copy_lane
    for (genvar s = 0; s < MAX_STAGES; s++) begin : g_copy_stage
      for (genvar f = 0; f < 2; f++) begin : g_copy_family
        if (s < CFG.stages && has_memory(CFG, 1'(f), s)) begin : g_copy
          always @(posedge clk) begin
            if (dut.g_lane[l].u_lane.g_stage[s].g_used.u_stage.g_family[f].g_mem.u_mem.en_i &&
                dut.g_lane[l].u_lane.g_stage[s].g_used.u_stage.g_family[f].g_mem.u_mem.write_i) begin
              tree_copy[l][f][s][int'(
                  dut.g_lane[l].u_lane.g_stage[s].g_used.u_stage.g_family[f].g_mem.u_mem.addr_i)] =
                  dut.g_lane[l].u_lane.g_stage[s].g_used.u_stage.g_family[f].g_mem.u_mem.node_i;
            end
          end
        end
      end
    end
  end

  function automatic hem_node_t mirror_node(int unsigned lane, logic family, int unsigned stage,
                                            int unsigned ptr);
    if (lane > 1 || stage >= MAX_STAGES || !tree_copy[lane][family][stage].exists(int'(ptr))) begin
      return 'x;
    end
    return tree_copy[lane][family][stage][int'(ptr)];
  endfunction


  // The root table copy is indexed by {family, vrf}, at the width of the
  // configured VRFs or of the full VRF field.
  function automatic hem_root_t mirror_root(int unsigned lane, int unsigned vrf, logic family);
    int unsigned size = $size(dut.g_lane[0].u_lane.u_ingress.root_mirror);
    int unsigned span = size / 2;
    int unsigned index = int'(family) * span + vrf;
    if (lane == 0) return dut.g_lane[0].u_lane.u_ingress.root_mirror[index];
    return dut.g_lane[1].u_lane.u_ingress.root_mirror[index];
  endfunction

  // WORD OWNERSHIP
  // Words of every tree last checked, per table, and the table owning each
  // word of each class.
  int unsigned  tree_words      [int]        [NUM_CLASSES][$];
  int           word_owner      [NUM_CLASSES][int];
  hem_ref_table checked_table   [int];
  int unsigned  checked_entries [int];  // model's tree entries at the last check
  string        checked_name    [int];
  int unsigned  tree_checks = 0;

  function automatic int unsigned class_depth(int unsigned class_id);
    if (class_id < MAX_STAGES) return depth(CFG, FAM_V6, class_id);
    if (class_id < 2 * MAX_STAGES) return depth(CFG, FAM_V4, class_id - MAX_STAGES);
    return 0;
  endfunction

  function automatic void own_words(int tree_id, int unsigned words[NUM_CLASSES][$]);
    if (tree_words.exists(tree_id)) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        int unsigned held[$] = tree_words[tree_id][c];
        foreach (held[i]) word_owner[c].delete(int'(held[i]));
      end
    end
    for (int c = 0; c < NUM_CLASSES; c++) begin
      int unsigned taken[$] = words[c];
      foreach (taken[i]) begin
        int ptr = int'(taken[i]);
        if (word_owner[c].exists(ptr) && word_owner[c][ptr] != tree_id) begin
          fail($sformatf(
               "tree: class %0d word %0d is in the trees of tables %0d and %0d",
               c,
               ptr,
               word_owner[c][ptr],
               tree_id
               ));
        end
        word_owner[c][ptr] = tree_id;
      end
    end
    for (int c = 0; c < NUM_CLASSES; c++) tree_words[tree_id][c] = words[c];
  endfunction

  function automatic void tree_view_clear();
    tree_words.delete();
    checked_table.delete();
    checked_entries.delete();
    checked_name.delete();
    for (int c = 0; c < NUM_CLASSES; c++) word_owner[c].delete();
    fill_clear();
  endfunction

  // OCCUPANCY
  // Lowest entry count of a non-root node seen by the tree checks, per
  // family and stage, since the last report.
  int unsigned fill_least[2][MAX_STAGES];
  int unsigned fill_nodes[2][MAX_STAGES];

  function automatic void fill_clear();
    foreach (fill_least[f, s]) begin
      fill_least[f][s] = '1;
      fill_nodes[f][s] = 0;
    end
  endfunction

  function automatic void note_fill(logic family, int unsigned stage, int unsigned count);
    if (count < fill_least[family][stage]) fill_least[family][stage] = count;
    fill_nodes[family][stage]++;
  endfunction

  initial fill_clear();

  // Fill is also given as branches in percent of the fan-out, so that a
  // node at the minimum shows 50%. A family with no non-root node checked
  // fails, because its figure would be empty.
  function automatic void occupancy_report(string what);
    for (int f = 0; f < 2; f++) begin
      logic        family = 1'(f);
      string       name = family ? "IPv6" : "IPv4";
      int unsigned fan = fanout(CFG, family);
      int unsigned nodes = 0;
      int unsigned least = '1;
      for (int s = first_stage(CFG, family); s < int'(CFG.stages); s++) begin
        if (fill_nodes[f][s] == 0) continue;
        nodes += fill_nodes[f][s];
        if (fill_least[f][s] < least) least = fill_least[f][s];
        $display("MEASURE occupancy %s, %s stage %0d%s: lowest fill %0d of %0d entries, %0d%% %s",
                 what, name, s, (s == int'(LAST_STAGE)) ? " (leaves)" : "", fill_least[f][s],
                 max_entries(CFG, family), (fill_least[f][s] + 1) * 100 / fan, $sformatf(
                 "of the fan-out, over %0d non-root nodes checked", fill_nodes[f][s]));
      end
      if (nodes == 0) begin
        fail($sformatf("occupancy %s: no non-root %s node was checked", what, name));
        continue;
      end
      $display("MEASURE occupancy %s, %s: lowest fill %0d of %0d entries, %0d%% of the fan-out, %s",
               what, name, least, max_entries(CFG, family), (least + 1) * 100 / fan, $sformatf(
               "at least half full (%0d entries) %s", min_entries(CFG, family), target_text(
               least >= min_entries(CFG, family))));
      if (least < min_entries(CFG, family)) begin
        fail($sformatf("occupancy %s: a non-root %s node held %0d entries", what, name, least));
      end else begin
        pass();
      end
    end
    fill_clear();
  endfunction

  // UPDATE LATENCY PER FAMILY
  // Successful commands, doorbell to completion, with the spread in
  // buckets of ten cycles to show which groups set the median. Commands
  // that waited behind others of their ring are printed against no target.
  function automatic void family_latency_clear();
    for (int f = 0; f < 2; f++) begin
      insert_by_family[f].delete();
      delete_by_family[f].delete();
    end
  endfunction

  function automatic void family_latency(string when, bit queued = 1'b0);
    int target = queued ? -1 : 100;
    for (int f = 0; f < 2; f++) begin
      string name = (f != 0) ? "IPv6" : "IPv4";
      latency_report($sformatf("%s insert %s, doorbell to completion", name, when),
                     insert_by_family[f], target);
      latency_report($sformatf("%s delete %s, doorbell to completion", name, when),
                     delete_by_family[f], target);
      $display("LATENCY histogram, %s insert %s:%s", name, when, histogram(insert_by_family[f], 10));
      $display("LATENCY histogram, %s delete %s:%s", name, when, histogram(delete_by_family[f], 10));
    end
    family_latency_clear();
  endfunction

  // TREE WALK
  function automatic string node_text(logic family, int unsigned stage, int unsigned ptr);
    return $sformatf("%s stage %0d word %0d", family ? "IPv6" : "IPv4", stage, ptr);
  endfunction

  function automatic bit walk_node(logic family, int unsigned stage, int unsigned ptr, bit is_root,
                                   bit has_low, order_key_t low, bit has_high, order_key_t high,
                                   ref tree_shape_t shape, ref int unsigned words[NUM_CLASSES][$],
                                   ref bit seen[int]);
    hem_node_t   node;
    hem_node_t   other;
    order_key_t  previous;
    shape_node_t summary;
    int unsigned count;
    int unsigned class_id = class_of(family, stage);
    string       where = node_text(family, stage, ptr);

    if (ptr >= depth(CFG, family, stage)) begin
      fail($sformatf("tree: %s is beyond the class depth %0d", where, depth(CFG, family, stage)));
      return 1'b0;
    end
    if (seen.exists(int'(class_id * 65536 + ptr))) begin
      fail($sformatf("tree: %s is reached twice", where));
      return 1'b0;
    end
    seen[int'(class_id*65536+ptr)] = 1'b1;
    words[class_id].push_back(ptr);

    node  = mirror_node(0, family, stage, ptr);
    other = mirror_node(1, family, stage, ptr);
    if ($isunknown(node) || node !== other) begin
      fail($sformatf("tree: %s differs between replicas or was never written", where));
      return 1'b0;
    end

    count = int'(node.count);
    if (count > max_entries(CFG, family)) begin
      fail($sformatf("tree: %s holds %0d entries", where, count));
      return 1'b0;
    end
    if (!is_root) note_fill(family, stage, count);
    if (!is_root && count < min_entries(CFG, family)) begin
      fail($sformatf(
           "tree: %s holds %0d entries, below the minimum of %0d",
           where,
           count,
           min_entries(
               CFG, family
           )
           ));
    end
    if (is_root && count == 0 && stage != LAST_STAGE) begin
      fail($sformatf("tree: root %s is empty and not a leaf", where));
    end

    for (int unsigned i = 0; i < count; i++) begin
      order_key_t key = {node.entries[i].addr, node.entries[i].code};
      if (i != 0 && key <= previous) begin
        fail($sformatf("tree: %s entry %0d is not above entry %0d", where, i, i - 1));
        return 1'b0;
      end
      if ((has_low && key <= low) || (has_high && key >= high)) begin
        fail($sformatf("tree: %s entry %0d lies outside its parent's bounds", where, i));
        return 1'b0;
      end
      previous = key;
    end

    summary.count = count;
    summary.first = {node.entries[0].addr, node.entries[0].code};
    summary.last  = previous;
    shape.nodes[stage].push_back(summary);
    shape.ptrs[stage].push_back(ptr);
    shape.entries += count;

    if (stage == LAST_STAGE) return 1'b1;
    if (count == 0) return 1'b1;
    for (int unsigned i = 0; i <= count; i++) begin
      bit child_low = (i == 0) ? has_low : 1'b1;
      bit child_high = (i == count) ? has_high : 1'b1;
      order_key_t lower = (i == 0) ? low : {node.entries[i-1].addr, node.entries[i-1].code};
      order_key_t upper = (i == count) ? high : {node.entries[i].addr, node.entries[i].code};
      if (!walk_node(
              family,
              stage + 1,
              int'(node.children[i]),
              1'b0,
              child_low,
              lower,
              child_high,
              upper,
              shape,
              words,
              seen
          )) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // The copies follow the memory writes. A command completes once its last
  // write wave is taken, and that wave writes the leaf stage a wave's length
  // later, so a check of the copies first waits that long.
  task automatic settle_waves();
    repeat (off_stage(CFG.stages)) @(posedge clk);
  endtask

  // Checks the tree of one VRF and family and returns its shape. Run only
  // while no command of that VRF is in progress.
  task automatic check_tree(int unsigned vrf, logic family, output tree_shape_t shape);
    hem_root_t    root;
    hem_root_t    other;
    hem_ref_table t = model.get_table(vrf, family);
    int unsigned  words                                                         [NUM_CLASSES][$];
    bit           seen                                                          [int];
    string        name = $sformatf("vrf %0d %s", vrf, family ? "IPv6" : "IPv4");

    settle_waves();
    root = mirror_root(0, vrf, family);
    other = mirror_root(1, vrf, family);
    shape.valid = 1'b0;
    shape.root_stage = -1;
    shape.entries = 0;
    for (int s = 0; s < MAX_STAGES; s++) begin
      shape.nodes[s].delete();
      shape.ptrs[s].delete();
    end
    tree_checks++;

    if ($isunknown(root.valid) || root !== other) begin
      fail($sformatf("tree: %s root entries differ between replicas or are unknown", name));
      return;
    end
    if (root.valid) begin
      if (root.stage < first_stage(CFG, family)) begin
        fail($sformatf("tree: %s root in stage %0d", name, root.stage));
        return;
      end
      shape.root_stage = int'(root.stage);
      shape.valid = walk_node(family, int'(root.stage), int'(root.ptr), 1'b1, 1'b0, '0, 1'b0, '0,
                              shape, words, seen);
    end else begin
      shape.valid = 1'b1;
    end
    if (!shape.valid) return;

    if (shape.entries != t.tree_entries()) begin
      fail($sformatf(
           "tree: %s holds %0d entries, the model's routes make %0d",
           name,
           shape.entries,
           t.tree_entries()
           ));
    end else begin
      pass();
    end
    own_words(model.table_id(vrf, family), words);
    checked_table[model.table_id(vrf, family)]   = t;
    checked_entries[model.table_id(vrf, family)] = t.tree_entries();
    checked_name[model.table_id(vrf, family)]    = name;
  endtask

  // CLASS ACCOUNTS
  // Deferred free is read before and after the free list, and the pair is
  // taken once both reads agree, so that a word leaving deferred free in
  // between is not lost.
  task automatic read_class(int unsigned class_id, output int unsigned free_words,
                            output int unsigned deferred_words);
    logic [31:0] first_read;
    logic [31:0] free_count;
    logic [31:0] second_read;
    reg_write(REG_ACCT_SELECT, class_id << 8);
    for (int attempt = 0; attempt < 20; attempt++) begin
      reg_read(REG_CLASS_DEFERRED, first_read);
      reg_read(REG_CLASS_FREE, free_count);
      reg_read(REG_CLASS_DEFERRED, second_read);
      if (first_read == second_read) break;
    end
    free_words = int'(free_count[16:0]);
    deferred_words = int'(second_read[16:0]);
  endtask

  // Every word of every tree class is in exactly one of a tree, its free
  // list and deferred free. Trees are counted from their last check, so
  // every table that has changed must have been checked since. A table
  // whose entry count moved is caught here, one changed back to the same
  // count is not.
  task automatic check_words(string when);
    foreach (tree_words[t]) begin
      if (checked_table.exists(t) && checked_table[t].tree_entries() != checked_entries[t]) begin
        fail($sformatf(
             "words %s: %s has %0d tree entries, %0d at its last tree check",
             when,
             checked_name[t],
             checked_table[t].tree_entries(),
             checked_entries[t]
             ));
      end
    end
    for (int c = 0; c < 2 * MAX_STAGES; c++) begin
      int unsigned free_words;
      int unsigned deferred_words;
      int unsigned in_trees = 0;
      if (class_depth(c) == 0) continue;
      read_class(c, free_words, deferred_words);
      foreach (tree_words[t]) in_trees += tree_words[t][c].size();
      if (in_trees + free_words + deferred_words != class_depth(c)) begin
        fail($sformatf(
             "words %s: class %0d has %0d in trees, %0d free and %0d in deferred free, depth %0d",
             when,
             c,
             in_trees,
             free_words,
             deferred_words,
             class_depth(
                 c
             )
             ));
      end else begin
        pass();
      end
    end
  endtask

  // Every word of every tree class is back on its free list.
  task automatic check_free_lists_full(string when, int unsigned timeout = 2000);
    longint unsigned start = cyc;
    for (int c = 0; c < 2 * MAX_STAGES; c++) begin
      int unsigned free_words;
      int unsigned deferred_words;
      if (class_depth(c) == 0) continue;
      forever begin
        read_class(c, free_words, deferred_words);
        if (deferred_words == 0 || cyc - start > timeout) break;
      end
      if (free_words != class_depth(c) || deferred_words != 0) begin
        fail($sformatf(
             "free lists %s: class %0d has %0d free and %0d in deferred free, init count %0d",
             when,
             c,
             free_words,
             deferred_words,
             class_depth(
                 c
             )
             ));
      end else begin
        pass();
      end
    end
  endtask

  // SEARCH PATHS
  // The path a search takes through the testbench copy of a tree, stopping
  // at a key found above the leaves.
  typedef struct {
    int         leaf;         // pointer of the leaf reached, -1 when found above it
    int         found_stage;  // stage holding the key, -1 when absent
    int         leaf_count;   // entries of the leaf reached
    order_key_t internal[$];  // entries of the internal nodes passed
  } search_t;

  function automatic void search_tree(int unsigned vrf, logic family, order_key_t key,
                                      output search_t result);
    hem_root_t   root = mirror_root(0, vrf, family);
    int unsigned stage;
    int unsigned ptr;
    result.leaf = -1;
    result.found_stage = -1;
    result.internal.delete();
    if (root.valid !== 1'b1) return;
    stage = int'(root.stage);
    ptr   = int'(root.ptr);
    forever begin
      hem_node_t   node = mirror_node(0, family, stage, ptr);
      int unsigned rank = 0;
      for (int unsigned i = 0; i < int'(node.count); i++) begin
        order_key_t here = {node.entries[i].addr, node.entries[i].code};
        if (stage != LAST_STAGE) result.internal.push_back(here);
        if (here == key) result.found_stage = int'(stage);
        if (here < key) rank = i + 1;
      end
      if (stage == LAST_STAGE) begin
        result.leaf = int'(ptr);
        result.leaf_count = int'(node.count);
        return;
      end
      if (result.found_stage >= 0) return;
      ptr   = int'(node.children[rank]);
      stage = stage + 1;
    end
  endfunction
