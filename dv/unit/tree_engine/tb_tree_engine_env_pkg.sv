// Behavioural tables and port models around the tree engine, with table checks.
// The models compare packed fields with int counters and indices, so zero
// extension and sign changes are intended, and records are passed whole
// where only some fields are read.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off UNUSEDSIGNAL */
// verilog_format: off
`pragma diagnostic ignore="-Wwidth-expand"
`pragma diagnostic ignore="-Wsign-conversion"
// verilog_format: on
package tb_tree_engine_env_pkg;
  import hem_pkg::*;
  import tb_tree_engine_ref_pkg::*;

  localparam int unsigned SLOT_W = $clog2(CFG.frame_len);
  localparam int unsigned NODE_SPACE = 1 << PTR_W;
  localparam int unsigned FREE_DELAY = lookup_latency(CFG) + CFG.frame_len;
  localparam int unsigned TREE_RESERVE = 2;
  localparam int unsigned WAVE_END = off_stage(CFG.stages);

  localparam byte WORD_TREE = 8'd1;
  localparam byte WORD_DEFERRED = 8'd2;

  // CHECK ACCOUNTING
  int unsigned checks_passed;
  int unsigned checks_failed;
  string case_label = "setup";
  longint cycle;

  function automatic void fail(string text);
    checks_failed++;
    $display("ERROR @%0d [%s] %s", cycle, case_label, text);
  endfunction

  function automatic void pass();
    checks_passed++;
  endfunction

  function automatic int unsigned random_below(int unsigned limit);
    return limit <= 1 ? 0 : $urandom_range(limit - 1, 0);
  endfunction

  function automatic logic [63:0] random64();
    return {$urandom(), $urandom()};
  endfunction

  function automatic logic [KEY_W-1:0] random128();
    return {$urandom(), $urandom(), $urandom(), $urandom()};
  endfunction

  // BEHAVIOURAL MEMORIES
  // Words never written read as the empty node that init leaves behind.
  hem_node_t node_mem[int];
  hem_root_t root_mem[int];
  hem_default_t default_mem[int];
  hem_ovf_entry_t ovf_mem[int];

  function automatic int node_index(logic family, int unsigned stage, int unsigned ptr);
    return int'((32'(family) * MAX_STAGES + stage) * NODE_SPACE + ptr);
  endfunction

  function automatic int table_index(logic family, int unsigned vrf);
    return int'((32'(family) << VRF_W) | vrf);
  endfunction

  function automatic hem_node_t node_read(logic family, int unsigned stage, int unsigned ptr);
    int index;
    index = node_index(family, stage, ptr);
    return node_mem.exists(index) ? node_mem[index] : '0;
  endfunction

  function automatic void node_write(logic family, int unsigned stage, int unsigned ptr,
                                     hem_node_t node);
    node_mem[node_index(family, stage, ptr)] = node;
  endfunction

  function automatic hem_root_t root_read(logic family, int unsigned vrf);
    int index;
    if (vrf >= CFG.vrfs) return '0;
    index = table_index(family, vrf);
    return root_mem.exists(index) ? root_mem[index] : '0;
  endfunction

  function automatic hem_default_t default_read(logic family, int unsigned vrf);
    int index;
    if (vrf >= CFG.vrfs) return '0;
    index = table_index(family, vrf);
    return default_mem.exists(index) ? default_mem[index] : '0;
  endfunction

  function automatic hem_ovf_entry_t ovf_read(int unsigned index);
    return ovf_mem.exists(index) ? ovf_mem[index] : '0;
  endfunction

  // NODE CLASSES
  function automatic logic class_family(int unsigned class_id);
    return class_id < MAX_STAGES ? FAM_V6 : FAM_V4;
  endfunction

  function automatic int unsigned class_stage(int unsigned class_id);
    return class_id % MAX_STAGES;
  endfunction

  function automatic int unsigned class_depth(int unsigned class_id);
    if (class_id == CLASS_OVF) return CFG.ovf_entries;
    if (class_id >= NUM_CLASSES) return 0;
    if (!has_memory(CFG, class_family(class_id), class_stage(class_id))) return 0;
    return depth(CFG, class_family(class_id), class_stage(class_id));
  endfunction

  function automatic int word_id(int unsigned class_id, int unsigned ptr);
    return int'(class_id * NODE_SPACE + ptr);
  endfunction

  // ROUTES AND THE COMMAND IN PROGRESS
  route_t routes[$];  // reference of every table
  route_t routes_old[$];  // before the command in progress
  route_t routes_new[$];  // after it, when it succeeds
  logic [KEY_W-1:0] probe_keys[$];  // keys checked after every write wave

  bit cmd_active;
  hem_cmd_t cmd;
  int unsigned cmd_part;
  kind_e cmd_kind;
  longint cmd_grant_cycle;
  int cmd_waves;
  int cmd_write_waves;
  int cmd_write_ops;
  bit cmd_cpl_posted;
  int cmd_adm_count;
  bit cmd_adm_refused;
  hem_status_e cmd_adm_status;
  int cmd_pops;
  int cmd_frees;
  int cmd_delta;
  int cmd_delta_count;

  function automatic void cmd_clear();
    cmd_waves = 0;
    cmd_write_waves = 0;
    cmd_write_ops = 0;
    cmd_cpl_posted = 0;
    cmd_adm_count = 0;
    cmd_adm_refused = 0;
    cmd_adm_status = ST_SUCCESS;
    cmd_pops = 0;
    cmd_frees = 0;
    cmd_delta = 0;
    cmd_delta_count = 0;
  endfunction

  // VRF MAP MODEL STATE
  int vrf_part[int];
  int route_count[int];
  bit map_pending;
  int unsigned map_wait;
  logic [VRF_W-1:0] map_vrf;
  hem_map_rsp_t drv_part_answer;

  function automatic int unsigned partition_of(int unsigned vrf);
    return vrf_part.exists(vrf) ? vrf_part[vrf] : vrf % CFG.partitions;
  endfunction

  function automatic int count_of(int unsigned vrf);
    return route_count.exists(vrf) ? route_count[vrf] : 0;
  endfunction

  // ALLOCATOR MODEL STATE
  int free_list[NUM_CLASSES][$];
  byte word_state[int];
  int word_vrf[int];
  int word_part[int];
  int deferred_word[$];
  longint deferred_release[$];
  bit adm_active;
  int promised[NUM_CLASSES];
  bit adm_pending;
  int unsigned adm_wait;
  hem_adm_req_t adm_request;
  bit pop_pending;
  int unsigned pop_wait;
  int unsigned pop_word_ptr;
  int unsigned adm_refuse_pct;
  logic drv_adm_done;
  hem_adm_rsp_t drv_adm_rsp;
  logic drv_pop_done;
  logic [PTR_W-1:0] drv_pop_ptr;

  function automatic void alloc_init();
    for (int unsigned class_id = 0; class_id < NUM_CLASSES; class_id++) begin
      free_list[class_id].delete();
      for (int unsigned ptr = 0; ptr < class_depth(class_id); ptr++) begin
        free_list[class_id].push_back(int'(ptr));
      end
      promised[class_id] = 0;
    end
  endfunction

  function automatic int unsigned class_reserve(int unsigned class_id);
    return class_id == CLASS_OVF ? 0 : TREE_RESERVE;
  endfunction

  // Mostly the word freed last, as from a stack, so that released words are
  // soon reused; otherwise a random one, so that pointers vary.
  function automatic int take_word(int unsigned class_id, int unsigned vrf, int unsigned part);
    int pick;
    int ptr;
    int word;
    if (free_list[class_id].size() == 0) return -1;
    pick = free_list[class_id].size() - 1;
    if (random_below(10) < 3) pick = int'(random_below(free_list[class_id].size()));
    ptr = free_list[class_id][pick];
    free_list[class_id][pick] = free_list[class_id][$];
    void'(free_list[class_id].pop_back());
    word = word_id(class_id, ptr);
    word_state[word] = WORD_TREE;
    word_vrf[word] = int'(vrf);
    word_part[word] = int'(part);
    return ptr;
  endfunction

  // Holds back every free word of a class but the maintenance reserve.
  int parked_class;
  int parked[$];

  function automatic void park_words(int unsigned class_id);
    parked_class = int'(class_id);
    while (free_list[class_id].size() > TREE_RESERVE)
    parked.push_back(free_list[class_id].pop_back());
  endfunction

  function automatic void unpark_words();
    while (parked.size() > 0) free_list[parked_class].push_back(parked.pop_back());
  endfunction

  function automatic bit word_owned(int unsigned class_id, int unsigned ptr, int unsigned vrf);
    int word;
    word = word_id(class_id, ptr);
    return word_state.exists(word) && word_state[word] == WORD_TREE && word_vrf[word] == vrf;
  endfunction

  // SEQUENCER AND LANE MODEL STATE
  logic drv_wave_ready;
  logic drv_wave_done;
  hem_tap_root_t [1:0] drv_tap_root;
  hem_tap_default_t [1:0] drv_tap_default;
  hem_tap_node_t [1:0][1:0][MAX_STAGES-1:0] drv_tap_node;
  hem_probe_rsp_t [1:0] drv_probe_rsp;
  hem_ovf_probe_rsp_t drv_ovf_probe_rsp;
  int unsigned scrub_pct;

  bit wave_busy;
  longint wave_start;
  hem_wave_t wave_cur;
  bit wave_writes;
  bit offer_waiting;
  hem_wave_t offer_held;

  int fault_wave;  // write wave whose writes are dropped, to prove the checks see it
  int write_wave_count;
  bit wave_dropped;
  bit probe_live[2];
  hem_root_t probe_root[2];
  logic [PTR_W-1:0] probe_ptr[2];
  bit probe_cand_valid[2];
  hem_value_t probe_cand[2];
  hem_ovf_probe_rsp_t ovf_result;

  // TREE WALK AND STRUCTURE
  typedef struct packed {
    logic [STAGE_W-1:0] stage;
    logic [PTR_W-1:0]   ptr;
    logic [COUNT_W:0]   next;
    logic               descended;
  } walk_frame_t;

  function automatic string table_text(logic family, int unsigned vrf);
    return $sformatf("%s vrf %0d", family ? "v6" : "v4", vrf);
  endfunction

  function automatic bit node_visit(logic family, int unsigned stage, int unsigned ptr, bit is_root,
                                    bit final_check, string where, ref bit seen[int],
                                    ref int words[$]);
    hem_node_t node;
    int word;
    bit ok;
    ok = 1'b1;
    if (!has_memory(CFG, family, stage) || ptr >= depth(CFG, family, stage)) begin
      fail($sformatf("%s: node pointer %0d at stage %0d is outside the memory", where, ptr, stage));
      return 1'b0;
    end
    word = word_id(class_of(family, stage), ptr);
    if (seen.exists(word)) begin
      fail($sformatf("%s: word %0d of stage %0d is linked twice", where, ptr, stage));
      return 1'b0;
    end
    seen[word] = 1'b1;
    words.push_back(word);
    node = node_read(family, stage, ptr);
    if (node.count > max_entries(CFG, family)) begin
      fail($sformatf("%s: node %0d/%0d holds %0d entries", where, stage, ptr, node.count));
      return 1'b0;
    end
    if (node.count == 0) begin
      fail($sformatf("%s: linked node %0d/%0d is empty", where, stage, ptr));
      return 1'b0;
    end
    if (final_check && !is_root && node.count < min_entries(CFG, family)) begin
      fail($sformatf(
           "%s: node %0d/%0d holds %0d entries, below the minimum %0d",
           where,
           stage,
           ptr,
           node.count,
           min_entries(
               CFG, family
           )
           ));
      ok = 1'b0;
    end
    for (int i = 0; i < node.count; i++) begin
      if (node.entries[i].addr > addr_ones(
              family
          ) || node.entries[i].code > tree_width(
              family
          )) begin
        fail($sformatf(
             "%s: node %0d/%0d entry %0d %s is outside the key space",
             where,
             stage,
             ptr,
             i,
             entry_text(
                 node.entries[i]
             )
             ));
        ok = 1'b0;
      end
      if (i > 0 && !entry_before(node.entries[i-1], node.entries[i])) begin
        fail($sformatf(
             "%s: node %0d/%0d entries %0d and %0d are out of order", where, stage, ptr, i - 1, i));
        ok = 1'b0;
      end
    end
    return ok;
  endfunction

  // In-order walk of one tree. Returns 0 when the structure is broken.
  function automatic bit walk_tree(logic family, int unsigned vrf, bit final_check,
                                   ref hem_entry_t entries[$], ref int words[$]);
    hem_root_t root;
    walk_frame_t stack[$];
    walk_frame_t frame;
    hem_node_t node;
    logic [PTR_W-1:0] child;
    bit seen[int];
    bit ok;
    string where;
    ok = 1'b1;
    where = table_text(family, vrf);
    entries.delete();
    words.delete();
    root = root_read(family, vrf);
    if (!root.valid) return 1'b1;
    if (!node_visit(family, root.stage, root.ptr, 1'b1, final_check, where, seen, words))
      return 1'b0;
    stack.push_back('{stage: root.stage, ptr: root.ptr, next: '0, descended: 1'b0});
    while (stack.size() > 0) begin
      frame = stack[$];
      node  = node_read(family, frame.stage, frame.ptr);
      if (frame.stage == LEAF_STAGE) begin
        for (int i = 0; i < node.count; i++) entries.push_back(node.entries[i]);
        void'(stack.pop_back());
      end else if (!frame.descended) begin
        frame.descended = 1'b1;
        stack[stack.size()-1] = frame;
        child = node.children[frame.next];
        if (!node_visit(
                family, frame.stage + 1, child, 1'b0, final_check, where, seen, words
            )) begin
          return 1'b0;
        end
        stack.push_back('{stage: frame.stage + 1'b1, ptr: child, next: '0, descended: 1'b0});
      end else if (frame.next < node.count) begin
        entries.push_back(node.entries[frame.next]);
        frame.next++;
        frame.descended = 1'b0;
        stack[stack.size()-1] = frame;
      end else begin
        void'(stack.pop_back());
      end
    end
    for (int i = 1; i < entries.size(); i++) begin
      if (!entry_before(entries[i-1], entries[i])) begin
        fail($sformatf(
             "%s: in-order entries %0d %s and %0d %s are not ascending",
             where,
             i - 1,
             entry_text(
                 entries[i-1]
             ),
             i,
             entry_text(
                 entries[i]
             )
             ));
        ok = 1'b0;
      end
    end
    return ok;
  endfunction

  function automatic void dump_entries(string title, ref hem_entry_t entries[$]);
    $display("    %s (%0d):", title, entries.size());
    foreach (entries[i]) $display("      %0d %s", i, entry_text(entries[i]));
  endfunction

  // Tree of one table against the entries its routes call for.
  function automatic void check_tree(logic family, int unsigned vrf, ref bit reach[int]);
    hem_entry_t seen_entries[$];
    hem_entry_t expected[$];
    int words[$];
    int bad;
    if (!walk_tree(family, vrf, 1'b1, seen_entries, words)) return;
    foreach (words[i]) reach[words[i]] = 1'b1;
    ref_entries(routes, family, vrf, expected);
    bad = -1;
    if (seen_entries.size() != expected.size()) begin
      bad = 0;
    end else begin
      foreach (expected[i]) begin
        if (bad < 0 && !entry_same(seen_entries[i], expected[i])) bad = i;
      end
    end
    if (bad >= 0) begin
      fail($sformatf(
           "%s: tree entries differ from the reference (first at %0d)", table_text(family, vrf), bad
           ));
      dump_entries("expected", expected);
      dump_entries("seen", seen_entries);
    end else begin
      pass();
    end
  endfunction

  function automatic void check_default(logic family, int unsigned vrf);
    hem_default_t seen;
    int index;
    seen  = default_read(family, vrf);
    index = find_route(routes, family, vrf, '0, 0);
    if (index < 0 && seen.valid) begin
      fail($sformatf("%s: default entry valid without a default route", table_text(family, vrf)));
    end else if (index >= 0 && (!seen.valid || seen.next_hop != routes[index].next_hop)) begin
      fail($sformatf(
           "%s: default entry %0d/%0h, expected next hop %0h",
           table_text(
               family, vrf
           ),
           seen.valid,
           seen.next_hop,
           routes[index].next_hop
           ));
    end else begin
      pass();
    end
  endfunction

  function automatic string ovf_name(int unsigned vrf, logic [KEY_W-1:0] prefix, int unsigned len);
    return $sformatf("%0d/%h/%0d", vrf, prefix & prefix_mask(FAM_V6, len), len);
  endfunction

  function automatic void check_ovf();
    int seen_count[string];
    int seen_hop[string];
    string name;
    bit ok;
    ok = 1'b1;
    foreach (ovf_mem[i]) begin
      if (ovf_mem[i].valid) begin
        name = ovf_name(ovf_mem[i].vrf, ovf_mem[i].prefix, ovf_mem[i].len);
        seen_count[name] = seen_count.exists(name) ? seen_count[name] + 1 : 1;
        seen_hop[name] = int'(ovf_mem[i].next_hop);
        if (!word_owned(CLASS_OVF, i, ovf_mem[i].vrf)) begin
          fail($sformatf(
               "overflow entry %0d is valid but its index is not allocated to vrf %0d",
               i,
               ovf_mem[i].vrf
               ));
          ok = 1'b0;
        end
      end
    end
    foreach (routes[i]) begin
      if (route_kind(routes[i].family, routes[i].len) == KIND_OVF) begin
        name = ovf_name(routes[i].vrf, routes[i].prefix, routes[i].len);
        if (!seen_count.exists(name)) begin
          fail($sformatf("overflow route %s is missing from the table", route_text(routes[i])));
          ok = 1'b0;
        end else begin
          if (seen_count[name] != 1 || seen_hop[name] != int'(routes[i].next_hop)) begin
            fail($sformatf(
                 "overflow route %s held %0d times with next hop %0h",
                 route_text(
                     routes[i]
                 ),
                 seen_count[name],
                 seen_hop[name]
                 ));
            ok = 1'b0;
          end
          seen_count.delete(name);
        end
      end
    end
    foreach (seen_count[key]) begin
      fail($sformatf("overflow table holds %s, which is not a route", key));
      ok = 1'b0;
    end
    if (ok) pass();
  endfunction

  // Every tree, default entry, overflow entry, word owner and route count.
  function automatic void check_all();
    bit tables[int];
    bit reach[int];
    int counts[int];
    int index;
    logic family;
    int unsigned vrf;
    foreach (routes[i]) begin
      tables[table_index(routes[i].family, routes[i].vrf)] = 1'b1;
      counts[routes[i].vrf] = counts.exists(routes[i].vrf) ? counts[routes[i].vrf] + 1 : 1;
    end
    foreach (root_mem[key]) if (root_mem[key].valid) tables[key] = 1'b1;
    foreach (default_mem[key]) if (default_mem[key].valid) tables[key] = 1'b1;
    foreach (tables[key]) begin
      family = key[VRF_W];
      vrf = key & ((1 << VRF_W) - 1);
      check_tree(family, vrf, reach);
      check_default(family, vrf);
    end
    check_ovf();

    foreach (word_state[word]) begin
      index = word / NODE_SPACE;
      if (index != CLASS_OVF && word_state[word] == WORD_TREE && !reach.exists(word)) begin
        fail($sformatf(
             "word %0d of class %0d is allocated but linked in no tree", word % NODE_SPACE, index));
      end
    end
    foreach (reach[word]) begin
      if (!word_state.exists(word) || word_state[word] != WORD_TREE) begin
        fail($sformatf(
             "word %0d of class %0d is linked but not allocated",
             word % NODE_SPACE,
             word / NODE_SPACE
             ));
      end else if (!tables.exists(
              table_index(class_family(word / NODE_SPACE), word_vrf[word])
          )) begin
        fail($sformatf(
             "word %0d of class %0d belongs to vrf %0d",
             word % NODE_SPACE,
             word / NODE_SPACE,
             word_vrf[word]
             ));
      end
    end

    foreach (route_count[key]) begin
      if (!counts.exists(key) && route_count[key] != 0) begin
        fail($sformatf("vrf %0d: route count %0d, expected 0", key, route_count[key]));
      end
    end
    foreach (counts[key]) begin
      if (count_of(key) != counts[key]) begin
        fail($sformatf("vrf %0d: route count %0d, expected %0d", key, count_of(key), counts[key]));
      end else begin
        pass();
      end
    end
  endfunction

  // LOOKUPS THROUGH THE BEHAVIOURAL TABLES
  function automatic void tree_search(logic family, int unsigned vrf, logic [ADDR_W-1:0] addr,
                                      logic [CODE_W-1:0] code, output bit cand_valid,
                                      output hem_value_t cand);
    hem_root_t root;
    hem_node_t node;
    logic [COUNT_W:0] rank;
    logic [PTR_W-1:0] ptr;
    cand_valid = 1'b0;
    cand = '0;
    root = root_read(family, vrf);
    if (!root.valid) return;
    ptr = root.ptr;
    for (int unsigned stage = root.stage; stage < CFG.stages; stage++) begin
      if (!has_memory(CFG, family, stage) || ptr >= depth(CFG, family, stage)) return;
      node = node_read(family, stage, ptr);
      rank = node_rank(node, addr, code);
      if (rank > 0) begin
        cand_valid = 1'b1;
        cand = node.entries[rank-1].value;
      end
      ptr = node.children[rank];
    end
  endfunction

  function automatic answer_t model_lookup(logic family, int unsigned vrf, logic [KEY_W-1:0] key);
    answer_t answer;
    hem_default_t dflt;
    hem_value_t cand;
    bit cand_valid;
    int best;
    best = -1;
    if (family == FAM_V6) begin
      foreach (ovf_mem[i]) begin
        if (ovf_mem[i].valid && ovf_mem[i].vrf == vrf && (key & prefix_mask(
                FAM_V6, ovf_mem[i].len
            )) == (ovf_mem[i].prefix & prefix_mask(
                FAM_V6, ovf_mem[i].len
            )) && (best < 0 || ovf_mem[i].len > ovf_mem[best].len)) begin
          best = i;
        end
      end
    end
    tree_search(family, vrf, tree_addr(family, key), '1, cand_valid, cand);
    dflt   = default_read(family, vrf);
    answer = '{status: RSP_MISS, len: '0, next_hop: '0};
    if (best >= 0) begin
      answer = '{status: RSP_HIT, len: ovf_mem[best].len, next_hop: ovf_mem[best].next_hop};
    end else if (cand_valid && cand.len != 0) begin
      answer = '{status: RSP_HIT, len: LEN_W'(cand.len), next_hop: cand.next_hop};
    end else if (dflt.valid) begin
      answer = '{status: RSP_DEFAULT, len: '0, next_hop: dflt.next_hop};
    end
    return answer;
  endfunction

  // Each key must answer as the old table or as the new one.
  function automatic void check_lookups(logic family, int unsigned vrf,
                                        ref logic [KEY_W-1:0] keys[$], ref route_t old_table[$],
                                        ref route_t new_table[$], input string what);
    answer_t seen;
    answer_t old_answer;
    answer_t new_answer;
    int bad;
    bad = 0;
    foreach (keys[i]) begin
      seen = model_lookup(family, vrf, keys[i]);
      old_answer = ref_lookup(old_table, family, vrf, keys[i]);
      if (seen == old_answer) continue;
      new_answer = ref_lookup(new_table, family, vrf, keys[i]);
      if (seen == new_answer) continue;
      bad++;
      if (bad <= 4) begin
        fail($sformatf(
             "%s: %s key %h answers %s, expected %s or %s",
             what,
             table_text(
                 family, vrf
             ),
             keys[i],
             answer_text(
                 seen
             ),
             answer_text(
                 old_answer
             ),
             answer_text(
                 new_answer
             )
             ));
      end
    end
    if (bad == 0) pass();
  endfunction

  function automatic void add_tree_keys(logic family, logic [ADDR_W-1:0] start,
                                        logic [ADDR_W-1:0] last, ref logic [KEY_W-1:0] keys[$]);
    logic [ADDR_W-1:0] addr[$];
    logic [ KEY_W-1:0] low;
    addr.push_back(start);
    addr.push_back(last);
    addr.push_back(start + ((last - start) >> 1));
    if (start != 0) addr.push_back(start - 1'b1);
    if (last != addr_ones(family)) addr.push_back(last + 1'b1);
    if (last != start) begin
      addr.push_back(start + 1'b1);
      addr.push_back(last - 1'b1);
      addr.push_back(start + (random64() % (last - start + 1'b1)));
    end
    foreach (addr[i]) begin
      low = family == FAM_V6 ? (random128() >> tree_width(FAM_V6)) : '0;
      keys.push_back(addr_key(family, addr[i]) | low);
    end
  endfunction

  function automatic void add_ovf_keys(route_t route, ref logic [KEY_W-1:0] keys[$]);
    logic [KEY_W-1:0] mask;
    logic [KEY_W-1:0] last;
    mask = prefix_mask(FAM_V6, route.len);
    last = route.prefix | ~mask;
    keys.push_back(route.prefix);
    keys.push_back(last);
    keys.push_back(route.prefix | (random128() & ~mask));
    if (route.prefix != 0) keys.push_back(route.prefix - 1'b1);
    if (last != '1) keys.push_back(last + 1'b1);
  endfunction

  function automatic void add_random_keys(logic family, int unsigned count,
                                          ref logic [KEY_W-1:0] keys[$]);
    for (int unsigned i = 0; i < count; i++) begin
      keys.push_back(family == FAM_V6 ? random128() : KEY_W'(random64() & addr_ones(family)));
    end
  endfunction

  // Keys of one table: the ends of its routes and their neighbours, plus random keys.
  function automatic void table_keys(logic family, int unsigned vrf, int unsigned limit,
                                     ref logic [KEY_W-1:0] keys[$]);
    route_t selected[$];
    keys.delete();
    table_routes(routes, family, vrf, selected);
    while (selected.size() > limit) selected.delete(random_below(selected.size()));
    foreach (selected[i]) begin
      case (route_kind(
          family, selected[i].len
      ))
        KIND_TREE: add_tree_keys(family, route_start(selected[i]), route_end(selected[i]), keys);
        KIND_OVF:  add_ovf_keys(selected[i], keys);
        default:   ;
      endcase
    end
    add_random_keys(family, 6, keys);
  endfunction

  // SIMPLE TREE COMMANDS
  // Walks a probe path, noting internal entries whose address lies in [low, high].
  function automatic void probe_path(
      logic family, hem_root_t root, logic [ADDR_W-1:0] addr, logic [CODE_W-1:0] code,
      logic [ADDR_W-1:0] low, logic [ADDR_W-1:0] high, output int leaf, output bit internal_hit);
    hem_node_t node;
    logic [COUNT_W:0] rank;
    logic [PTR_W-1:0] ptr;
    leaf = -1;
    internal_hit = 1'b0;
    ptr = root.ptr;
    for (int unsigned stage = root.stage; stage < CFG.stages; stage++) begin
      node = node_read(family, stage, ptr);
      if (stage == LEAF_STAGE) begin
        leaf = int'(ptr);
        return;
      end
      for (int i = 0; i < node.count; i++) begin
        if (node.entries[i].addr >= low && node.entries[i].addr <= high) internal_hit = 1'b1;
      end
      rank = node_rank(node, addr, code);
      ptr  = node.children[rank];
    end
  endfunction

  // A tree command that this release must carry out: one leaf, in place, with room.
  function automatic bit tree_simple(route_t route, bit is_delete, output string why);
    hem_root_t root;
    hem_node_t leaf;
    logic [ADDR_W-1:0] start;
    logic [ADDR_W-1:0] last;
    logic [ADDR_W-1:0] high;
    int leaf_start;
    int leaf_end;
    bit hit_start;
    bit hit_end;
    bit has_start;
    int boundary;
    int unsigned added;
    int unsigned removed;
    root = root_read(route.family, route.vrf);
    why  = "";
    if (!root.valid) begin
      why = "empty tree";
      return 1'b1;
    end
    start = route_start(route);
    last  = route_end(route);
    high  = last == addr_ones(route.family) ? last : last + 1'b1;
    probe_path(route.family, root, start, CODE_W'(route.len), start, high, leaf_start, hit_start);
    if (last == addr_ones(route.family)) begin
      leaf_end = leaf_start;
      hit_end  = hit_start;
    end else begin
      probe_path(route.family, root, last + 1'b1, '0, start, high, leaf_end, hit_end);
    end
    if (leaf_start != leaf_end) begin
      why = "the start and end+1 paths end in different leaves";
      return 1'b0;
    end
    if (hit_start || hit_end) begin
      why = "an internal node holds an entry in [s, e+1]";
      return 1'b0;
    end
    leaf = node_read(route.family, LEAF_STAGE, leaf_start);
    has_start = 1'b0;
    boundary = -1;
    for (int i = 0; i < leaf.count; i++) begin
      if (leaf.entries[i].addr == start && leaf.entries[i].code == route.len) has_start = 1'b1;
      if (last != addr_ones(
              route.family
          ) && leaf.entries[i].addr == last + 1'b1 && leaf.entries[i].code == 0) begin
        boundary = i;
      end
    end
    if (!is_delete) begin
      added = has_start ? 0 : 1 + ((last != addr_ones(route.family) && boundary < 0) ? 1 : 0);
      if (leaf.count + added > max_entries(CFG, route.family)) begin
        why = "the leaf has no room";
        return 1'b0;
      end
      why = has_start ? "replace in one leaf" : "insert into a leaf with room";
      return 1'b1;
    end
    removed = 1 + ((boundary >= 0 && leaf.entries[boundary].aux == hem_value_t'(VALUE_W'(1))) ? 1 : 0);
    if (root.stage != LEAF_STAGE && leaf.count < removed + min_entries(CFG, route.family)) begin
      why = "the leaf would fall below its minimum";
      return 1'b0;
    end
    why = "delete in one leaf";
    return 1'b1;
  endfunction

  // PRELOADED TREES
  // Writes the tree of a route set straight into the memories: one leaf, or a
  // root over leaves of the given sizes. The words come from the allocator
  // model, so ownership checks cover them.
  function automatic void preload_table(logic family, int unsigned vrf, ref route_t added[$],
                                        input int leaf_sizes[$]);
    hem_entry_t entries[$];
    hem_node_t leaf;
    hem_node_t parent;
    hem_root_t root;
    int total;
    int pos;
    int ptr;
    int parent_ptr;
    foreach (added[i]) begin
      routes.push_back(added[i]);
      route_count[vrf] = count_of(vrf) + 1;
    end
    ref_entries(routes, family, vrf, entries);
    if (leaf_sizes.size() == 0) leaf_sizes.push_back(entries.size());
    total = leaf_sizes.size() - 1;
    foreach (leaf_sizes[i]) total += leaf_sizes[i];
    if (total != entries.size() || leaf_sizes.size() > fanout(CFG, family)) begin
      fail($sformatf(
           "preload of %s: %0d entries do not fit the leaf sizes given",
           table_text(
               family, vrf
           ),
           entries.size()
           ));
      return;
    end
    root = '0;
    root.valid = 1'b1;
    parent = '0;
    parent_ptr = -1;
    if (leaf_sizes.size() > 1) begin
      parent_ptr = take_word(class_of(family, LEAF_STAGE - 1), vrf, partition_of(vrf));
      parent.count = COUNT_W'(leaf_sizes.size() - 1);
      root.stage = STAGE_W'(LEAF_STAGE - 1);
      root.ptr = PTR_W'(parent_ptr);
    end
    pos = 0;
    foreach (leaf_sizes[i]) begin
      leaf = '0;
      leaf.count = COUNT_W'(leaf_sizes[i]);
      for (int j = 0; j < leaf_sizes[i]; j++) leaf.entries[j] = entries[pos+j];
      pos += leaf_sizes[i];
      ptr = take_word(class_of(family, LEAF_STAGE), vrf, partition_of(vrf));
      node_write(family, LEAF_STAGE, ptr, leaf);
      if (parent_ptr < 0) begin
        root.stage = STAGE_W'(LEAF_STAGE);
        root.ptr   = PTR_W'(ptr);
      end else begin
        parent.children[i] = PTR_W'(ptr);
        if (i < leaf_sizes.size() - 1) begin
          parent.entries[i] = entries[pos];
          pos++;
        end
      end
    end
    if (parent_ptr >= 0) node_write(family, LEAF_STAGE - 1, parent_ptr, parent);
    root_mem[table_index(family, vrf)] = root;
  endfunction

  // VRF MAP MODEL
  function automatic void map_step(hem_map_req_t query, hem_route_delta_t delta);
    bit answered;
    answered = drv_part_answer.valid;
    drv_part_answer = '0;
    if (answered) begin
      map_pending = 1'b0;
    end else if (map_pending && !query.valid) begin
      fail("partition query dropped before its answer");
      map_pending = 1'b0;
    end else if (map_pending && query.vrf != map_vrf) begin
      fail("partition query changed before its answer");
    end
    if (query.valid && !map_pending && !answered) begin
      map_pending = 1'b1;
      map_vrf = query.vrf;
      map_wait = random_below(4);
    end
    if (map_pending && !answered) begin
      if (map_wait == 0) begin
        drv_part_answer.valid = 1'b1;
        drv_part_answer.ok = map_vrf < CFG.vrfs;
        drv_part_answer.partition = map_vrf < CFG.vrfs ? PART_W'(partition_of(map_vrf)) : '0;
      end else begin
        map_wait--;
      end
    end

    if (delta.valid) begin
      if (!cmd_active || delta.vrf != cmd.vrf) begin
        fail($sformatf("route count change for vrf %0d outside its command", delta.vrf));
      end
      route_count[delta.vrf] = count_of(delta.vrf) + (delta.decrement ? -1 : 1);
      if (count_of(delta.vrf) < 0) fail($sformatf("vrf %0d route count below zero", delta.vrf));
      cmd_delta += delta.decrement ? -1 : 1;
      cmd_delta_count++;
    end
  endfunction

  // ALLOCATOR MODEL
  function automatic void adm_answer();
    bit room;
    bit wanted;
    room   = 1'b1;
    wanted = 1'b0;
    for (int unsigned class_id = 0; class_id < NUM_CLASSES; class_id++) begin
      if (adm_request.count[class_id] != 0) begin
        wanted = 1'b1;
        if (class_depth(class_id) == 0) begin
          fail($sformatf("admission asks for class %0d, which has no memory", class_id));
        end
        if (adm_request.count[class_id] + class_reserve(
                class_id
            ) > free_list[class_id].size()) begin
          room = 1'b0;
        end
      end
    end
    drv_adm_rsp = '{ok: 1'b1, status: ST_SUCCESS};
    if (!room) begin
      drv_adm_rsp = '{ok: 1'b0, status: ST_NO_SPACE};
    end else if (wanted && random_below(100) < adm_refuse_pct) begin
      drv_adm_rsp = '{ok: 1'b0, status: random_below(2) != 0 ? ST_NO_SPACE : ST_CAP_EXCEEDED};
    end
    if (drv_adm_rsp.ok) begin
      adm_active = 1'b1;
      for (int unsigned class_id = 0; class_id < NUM_CLASSES; class_id++) begin
        promised[class_id] = adm_request.count[class_id];
      end
    end else begin
      cmd_adm_refused = 1'b1;
      cmd_adm_status  = drv_adm_rsp.status;
    end
  endfunction

  function automatic void free_word(hem_free_t free);
    int word;
    logic family;
    hem_entry_t entries[$];
    int words[$];
    word = word_id(free.class_id, free.ptr);
    if (!cmd_active) fail("word freed outside a command");
    if (free.partition != cmd_part) begin
      fail($sformatf(
           "word freed for partition %0d by a command of partition %0d", free.partition, cmd_part));
    end
    if (class_depth(free.class_id) == 0 || free.ptr >= class_depth(free.class_id)) begin
      fail($sformatf("freed word %0d of class %0d does not exist", free.ptr, free.class_id));
      return;
    end
    if (!word_state.exists(word)) begin
      fail($sformatf("freed word %0d of class %0d was never allocated", free.ptr, free.class_id));
      return;
    end
    if (word_state[word] != WORD_TREE) begin
      fail($sformatf("word %0d of class %0d freed twice", free.ptr, free.class_id));
      return;
    end
    if (wave_busy && wave_writes && cycle < wave_start + WAVE_END) begin
      fail($sformatf("word %0d of class %0d freed before its wave is done", free.ptr, free.class_id
           ));
    end
    if (free.class_id == CLASS_OVF) begin
      if (ovf_read(free.ptr).valid)
        fail($sformatf("overflow entry %0d freed while valid", free.ptr));
    end else begin
      family = class_family(free.class_id);
      void'(walk_tree(family, word_vrf[word], 1'b0, entries, words));
      foreach (words[i]) begin
        if (words[i] == word) begin
          fail($sformatf("word %0d of class %0d freed while still linked", free.ptr, free.class_id
               ));
        end
      end
    end
    word_state[word] = WORD_DEFERRED;
    deferred_word.push_back(word);
    deferred_release.push_back(cycle + FREE_DELAY);
    cmd_frees++;
  endfunction

  function automatic void alloc_step(logic adm_valid, hem_adm_req_t adm, logic adm_release,
                                     logic pop_valid, logic [CLASS_W-1:0] pop_class,
                                     logic free_valid, hem_free_t free);
    bit adm_taken;
    bit pop_taken;
    int ptr;
    int word;
    adm_taken = drv_adm_done;
    pop_taken = drv_pop_done;
    drv_adm_done = 1'b0;
    drv_pop_done = 1'b0;

    if (adm_release) begin
      adm_active = 1'b0;
      for (int unsigned class_id = 0; class_id < NUM_CLASSES; class_id++) promised[class_id] = 0;
    end

    // admission
    if (adm_taken) begin
      adm_pending = 1'b0;
    end else if (adm_valid && !adm_pending) begin
      if (!cmd_active) fail("admission outside a command");
      if (adm_active) fail("second admission before the first was released");
      if (adm.partition != cmd_part) begin
        fail($sformatf(
             "admission for partition %0d, command of partition %0d", adm.partition, cmd_part));
      end
      adm_request = adm;
      adm_pending = 1'b1;
      adm_wait = random_below(4);
      cmd_adm_count++;
    end
    if (adm_pending && !adm_taken) begin
      if (adm_wait == 0) begin
        adm_answer();
        drv_adm_done = 1'b1;
      end else begin
        adm_wait--;
      end
    end

    // pop
    if (pop_taken) begin
      pop_pending = 1'b0;
    end else if (pop_valid && !pop_pending) begin
      if (!adm_active || pop_class >= NUM_CLASSES || promised[pop_class] == 0) begin
        fail($sformatf("pop of class %0d without an admitted word", pop_class));
      end else begin
        promised[pop_class]--;
      end
      ptr = pop_class < NUM_CLASSES ? take_word(pop_class, cmd.vrf, cmd_part) : -1;
      if (ptr < 0) begin
        fail($sformatf("pop of class %0d with an empty free list", pop_class));
        ptr = 0;
      end
      pop_word_ptr = ptr;
      pop_pending = 1'b1;
      pop_wait = random_below(3);
      cmd_pops++;
    end
    if (pop_pending && !pop_taken) begin
      if (pop_wait == 0) begin
        drv_pop_done = 1'b1;
        drv_pop_ptr  = PTR_W'(pop_word_ptr);
      end else begin
        pop_wait--;
      end
    end

    // deferred free
    if (free_valid) free_word(free);
    while (deferred_word.size() > 0 && deferred_release[0] <= cycle) begin
      word = deferred_word.pop_front();
      void'(deferred_release.pop_front());
      word_state.delete(word);
      word_vrf.delete(word);
      word_part.delete(word);
      free_list[word/NODE_SPACE].push_back(word % NODE_SPACE);
    end
  endfunction

  // SEQUENCER AND LANES
  function automatic int memory_id(hem_wave_op_t op);
    case (op.target)
      TGT_NODE: return int'(op.family) * MAX_STAGES + int'(op.stage);
      TGT_ROOT: return 100;
      TGT_DEFAULT: return 101;
      default: return 102;
    endcase
  endfunction

  function automatic void check_node_write(hem_wave_op_t op);
    hem_node_t node;
    node = op.node;
    if (node.count > max_entries(CFG, op.family)) begin
      fail($sformatf("node write %0d/%0d holds %0d entries", op.stage, op.addr, node.count));
    end
    for (int i = 1; i < node.count && i < MAX_ENTRIES; i++) begin
      if (!entry_before(node.entries[i-1], node.entries[i])) begin
        fail($sformatf(
             "node write %0d/%0d: entries %0d and %0d out of order", op.stage, op.addr, i - 1, i));
      end
    end
  endfunction

  function automatic void wave_accept(hem_wave_t wave, hem_vrf_use_t engine_vrf);
    bit used[int];
    bit probing;
    hem_wave_op_t op;
    wave_cur = wave;
    wave_busy = 1'b1;
    wave_start = cycle;
    wave_writes = 1'b0;
    probing = wave.probe[0].valid || wave.probe[1].valid;
    if (!cmd_active) fail("wave offered with no command held");
    if (cmd_cpl_posted) fail("wave offered after the completion");
    for (int i = 0; i < WAVE_WRITES; i++) begin
      op = wave.ops[i];
      if (!op.valid) continue;
      if (used.exists(memory_id(op))) fail($sformatf("two operations on one memory (op %0d)", i));
      used[memory_id(op)] = 1'b1;
      if (op.op == MNT_WRITE) wave_writes = 1'b1;
      if (op.op == MNT_NONE || (op.op == MNT_READ && op.target != TGT_NODE)) begin
        fail($sformatf("op %0d: operation %s on target %s", i, op.op.name(), op.target.name()));
      end
      case (op.target)
        TGT_NODE: begin
          if (!has_memory(
                  CFG, op.family, op.stage
              ) || op.addr >= depth(
                  CFG, op.family, op.stage
              )) begin
            fail($sformatf("op %0d: node %0d/%0d is outside the memories", i, op.stage, op.addr));
          end else if (op.op == MNT_WRITE) begin
            if (!word_owned(class_of(op.family, op.stage), op.addr, cmd.vrf)) begin
              fail($sformatf(
                   "op %0d: write to node %0d/%0d, which vrf %0d does not own",
                   i,
                   op.stage,
                   op.addr,
                   cmd.vrf
                   ));
            end
            if (op.family != cmd.family)
              fail($sformatf("op %0d: node write of the other family", i));
            check_node_write(op);
          end
        end
        TGT_ROOT: begin
          if (probing) fail("a probe and a root write in one wave share the root table");
          if (op.family != cmd.family || op.addr != cmd.vrf) begin
            fail($sformatf("op %0d: root write to %s", i, table_text(op.family, op.addr)));
          end
          if (op.root.valid && (!has_memory(
                  CFG, op.family, op.root.stage
              ) || !word_owned(
                  class_of(op.family, op.root.stage), op.root.ptr, cmd.vrf
              ))) begin
            fail($sformatf(
                 "op %0d: root points at %0d/%0d, not a word of vrf %0d",
                 i,
                 op.root.stage,
                 op.root.ptr,
                 cmd.vrf
                 ));
          end
        end
        TGT_DEFAULT: begin
          if (probing) fail("a probe and a default write in one wave share the default table");
          if (op.family != cmd.family || op.addr != cmd.vrf) begin
            fail($sformatf("op %0d: default write to %s", i, table_text(op.family, op.addr)));
          end
        end
        default: begin
          if (op.addr >= CFG.ovf_entries || !word_owned(CLASS_OVF, op.addr, cmd.vrf)) begin
            fail($sformatf(
                 "op %0d: overflow write to entry %0d, which vrf %0d does not own",
                 i,
                 op.addr,
                 cmd.vrf
                 ));
          end
          if (op.ovf.valid && (op.ovf.vrf != cmd.vrf || op.ovf.len != cmd.len)) begin
            fail($sformatf("op %0d: overflow entry for vrf %0d len %0d", i, op.ovf.vrf, op.ovf.len
                 ));
          end
        end
      endcase
    end
    if (wave_writes && (!engine_vrf.valid || engine_vrf.vrf != cmd.vrf)) begin
      fail("engine_vrf does not show the command's vrf during a write wave");
    end
    cmd_waves++;
    if (wave_writes) begin
      cmd_write_waves++;
      write_wave_count++;
    end
    wave_dropped = wave_writes && write_wave_count == fault_wave;
    foreach (wave.ops[i]) if (wave.ops[i].valid && wave.ops[i].op == MNT_WRITE) cmd_write_ops++;
    for (int lane = 0; lane < 2; lane++) begin
      probe_live[lane] = wave.probe[lane].valid;
      probe_root[lane] = '0;
      probe_cand_valid[lane] = 1'b0;
      probe_cand[lane] = '0;
    end
  endfunction

  function automatic void apply_op(hem_wave_op_t op);
    if (!op.valid || op.op != MNT_WRITE || wave_dropped) return;
    case (op.target)
      TGT_NODE: node_write(op.family, op.stage, op.addr, op.node);
      TGT_ROOT: root_mem[table_index(op.family, op.addr)] = op.root;
      TGT_DEFAULT: default_mem[table_index(op.family, op.addr)] = op.dflt;
      default: ovf_mem[op.addr] = op.ovf;
    endcase
  endfunction

  function automatic void ovf_probe_search(hem_ovf_probe_t probe);
    logic [KEY_W-1:0] mask;
    ovf_result = '0;
    ovf_result.valid = 1'b1;
    mask = prefix_mask(FAM_V6, probe.len);
    for (int unsigned i = 0; i < CFG.ovf_entries; i++) begin
      if (!ovf_mem.exists(i) || ovf_result.hit) continue;
      if (ovf_mem[i].valid && ovf_mem[i].vrf == probe.vrf && ovf_mem[i].len == probe.len &&
          (ovf_mem[i].prefix & mask) == (probe.prefix & mask)) begin
        ovf_result.hit   = 1'b1;
        ovf_result.index = OVF_IDX_W'(i);
        ovf_result.entry = ovf_mem[i];
      end
    end
  endfunction

  // Memory accesses of wave cycle k; taps go out in the next cycle.
  function automatic void wave_cycle(int unsigned k);
    hem_probe_t probe;
    hem_node_t node;
    logic [COUNT_W:0] rank;
    bit reads[2][2];
    for (int lane = 0; lane < 2; lane++) begin
      reads[lane][0] = 1'b0;
      reads[lane][1] = 1'b0;
    end

    if (k == OFF_ROOT) begin
      for (int lane = 0; lane < 2; lane++) begin
        probe = wave_cur.probe[lane];
        if (!probe_live[lane]) continue;
        probe_root[lane] = root_read(probe.family, probe.vrf);
        probe_ptr[lane] = probe_root[lane].ptr;
        drv_tap_root[lane] = '{valid: 1'b1, wave: '0, ecc: ECC_CLEAN, root: probe_root[lane]};
      end
    end
    if (k == OFF_OVF && wave_cur.ovf_probe.valid) ovf_probe_search(wave_cur.ovf_probe);
    if (k == OFF_ROOT || k == OFF_OVF) begin
      foreach (wave_cur.ops[i]) begin
        if (wave_cur.ops[i].target inside {TGT_ROOT, TGT_OVF}) apply_op(wave_cur.ops[i]);
      end
    end

    for (int unsigned stage = 0; stage < CFG.stages; stage++) begin
      if (k != off_stage(stage)) continue;
      for (int lane = 0; lane < 2; lane++) begin
        probe = wave_cur.probe[lane];
        if (!probe_live[lane] || !probe_root[lane].valid || stage < probe_root[lane].stage ||
            !has_memory(
                CFG, probe.family, stage
            )) begin
          continue;
        end
        reads[lane][probe.family] = 1'b1;
        if (probe_ptr[lane] >= depth(CFG, probe.family, stage)) begin
          fail($sformatf(
               "lane %0d probe reads node %0d/%0d outside the memory", lane, stage, probe_ptr[lane]
               ));
          probe_root[lane].valid = 1'b0;
          continue;
        end
        node = node_read(probe.family, stage, probe_ptr[lane]);
        drv_tap_node[lane][probe.family][stage] = '{
            valid: 1'b1,
            wave: '0,
            ecc: ECC_CLEAN,
            ptr: probe_ptr[lane],
            node: node
        };
        rank = node_rank(node, tree_addr(probe.family, probe.key), probe.code);
        if (rank > 0) begin
          probe_cand_valid[lane] = 1'b1;
          probe_cand[lane] = node.entries[rank-1].value;
        end
        probe_ptr[lane] = node.children[rank];
      end
      foreach (wave_cur.ops[i]) begin
        if (!wave_cur.ops[i].valid || wave_cur.ops[i].target != TGT_NODE ||
            wave_cur.ops[i].stage != stage) begin
          continue;
        end
        if (reads[0][wave_cur.ops[i].family] || reads[1][wave_cur.ops[i].family]) begin
          fail($sformatf(
               "op %0d on node memory %0d/%0d meets a probe read in the same slot",
               i,
               wave_cur.ops[i].family,
               stage
               ));
        end
        if (wave_cur.ops[i].op == MNT_READ && has_memory(
                CFG, wave_cur.ops[i].family, stage
            ) && wave_cur.ops[i].addr < depth(
                CFG, wave_cur.ops[i].family, stage
            )) begin
          node = node_read(wave_cur.ops[i].family, stage, wave_cur.ops[i].addr);
          for (int lane = 0; lane < 2; lane++) begin
            drv_tap_node[lane][wave_cur.ops[i].family][stage] = '{
                valid: 1'b1,
                wave: '0,
                ecc: ECC_CLEAN,
                ptr: wave_cur.ops[i].addr,
                node: node
            };
          end
        end
        apply_op(wave_cur.ops[i]);
      end
    end

    if (k == off_default(CFG)) begin
      for (int lane = 0; lane < 2; lane++) begin
        probe = wave_cur.probe[lane];
        if (!probe_live[lane]) continue;
        drv_tap_default[lane] = '{valid: 1'b1, wave: '0, ecc: ECC_CLEAN, dflt: default_read(probe.family, probe.vrf)};
      end
      foreach (wave_cur.ops[i])
      if (wave_cur.ops[i].target == TGT_DEFAULT) apply_op(wave_cur.ops[i]);
    end

    if (k == OFF_OVF + OVF_CYCLES - 1 && wave_cur.ovf_probe.valid) drv_ovf_probe_rsp = ovf_result;

    if (k == WAVE_END - 1) begin
      for (int lane = 0; lane < 2; lane++) begin
        if (!probe_live[lane]) continue;
        drv_probe_rsp[lane] = '{
            valid: 1'b1,
            wave: '0,
            root_valid: probe_root[lane].valid,
            cand_valid: probe_cand_valid[lane],
            cand: probe_cand[lane],
            error: 1'b0
        };
      end
      drv_wave_done = 1'b1;
    end
  endfunction

  // After a write wave every key of the command answers old or new.
  function automatic void wave_finish();
    hem_entry_t entries[$];
    int words[$];
    wave_busy = 1'b0;
    if (!wave_writes) return;
    if (cmd_kind == KIND_TREE) void'(walk_tree(cmd.family, cmd.vrf, 1'b0, entries, words));
    check_lookups(cmd.family, cmd.vrf, probe_keys, routes_old, routes_new, "after a write wave");
  endfunction

  // The tap array is too wide for one fill literal.
  function automatic void clear_tap_nodes();
    for (int lane = 0; lane < 2; lane++) begin
      for (int family = 0; family < 2; family++) begin
        for (int stage = 0; stage < MAX_STAGES; stage++) drv_tap_node[lane][family][stage] = '0;
      end
    end
  endfunction

  function automatic void lanes_step(logic [SLOT_W-1:0] slot, logic wave_valid, hem_wave_t wave,
                                     hem_vrf_use_t engine_vrf);
    bit accepted;
    logic [SLOT_W-1:0] next_slot;
    accepted = drv_wave_ready && wave_valid;
    drv_wave_done = 1'b0;
    drv_tap_root = '0;
    drv_tap_default = '0;
    drv_probe_rsp = '0;
    drv_ovf_probe_rsp = '0;
    clear_tap_nodes();

    if (offer_waiting && !wave_valid) fail("wave withdrawn before it was accepted");
    if (offer_waiting && wave_valid && wave != offer_held) fail("wave changed while offered");
    offer_waiting = wave_valid && !accepted;
    offer_held = wave;

    if (accepted) wave_accept(wave, engine_vrf);
    if (wave_busy) begin
      wave_cycle(int'(cycle - wave_start));
      if (cycle - wave_start == longint'(WAVE_END)) wave_finish();
    end

    next_slot = slot == SLOT_W'(CFG.frame_len - 1) ? '0 : slot + 1'b1;
    drv_wave_ready = next_slot == 0 && !wave_busy && random_below(100) >= scrub_pct;
  endfunction

endpackage
