// Unit testbench of one lookup lane with a trivial overflow model.
module tb
  import hem_pkg::*;
;

  localparam hem_cfg_t CFG = HEM_CFG_REDUCED;
  localparam int unsigned SLOT_W = $clog2(CFG.frame_len);
  localparam int unsigned LATENCY = lookup_latency(CFG);
  localparam int unsigned PROBE_CYCLE = off_stage(CFG.stages);
  localparam int unsigned LEAF = CFG.stages - 1;
  localparam int unsigned TRAFFIC_CYCLES = 8000;
  localparam int unsigned WATCHDOG = 200000;
  localparam int unsigned VRFS_USED = 8;

  logic                                          clk;
  logic                                          rst_n;
  logic             [SLOT_W-1:0]                 slot;
  logic                                          init_done;
  logic                                          req_valid;
  logic                                          req_ready;
  hem_req_t                                      req;
  logic                                          rsp_valid;
  hem_rsp_t                                      rsp;
  hem_probe_t                                    probe;
  hem_probe_rsp_t                                probe_rsp;
  hem_mnt_root_t                                 mnt_root;
  hem_tap_root_t                                 tap_root;
  hem_mnt_default_t                              mnt_default;
  hem_tap_default_t                              tap_default;
  hem_mnt_node_t    [       1:0][MAX_STAGES-1:0] mnt_node;
  hem_tap_node_t    [       1:0][MAX_STAGES-1:0] tap_node;
  hem_ovf_query_t                                ovf_query;
  hem_ovf_result_t                               ovf_result;
  hem_ecc_event_t   [ECC_EVENTS-1:0]             ecc_event;

  hem_frame #(
      .CFG(CFG)
  ) u_frame (
      .clk   (clk),
      .rst_n (rst_n),
      .slot_o(slot)
  );

  hem_lane #(
      .CFG(CFG)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .slot_i       (slot),
      .init_done_i  (init_done),
      .req_valid_i  (req_valid),
      .req_ready_o  (req_ready),
      .req_i        (req),
      .rsp_valid_o  (rsp_valid),
      .rsp_o        (rsp),
      .probe_i      (probe),
      .probe_rsp_o  (probe_rsp),
      .mnt_root_i   (mnt_root),
      .tap_root_o   (tap_root),
      .mnt_default_i(mnt_default),
      .tap_default_o(tap_default),
      .mnt_node_i   (mnt_node),
      .tap_node_o   (tap_node),
      .ovf_query_o  (ovf_query),
      .ovf_result_i (ovf_result),
      .ctr_valid_i  (1'b0),
      .ctr_vrf_i    ('0),
      .ctr_clear_i  (1'b0),
      .ctr_done_o   (),
      .ctr_hit_o    (),
      .ctr_miss_o   (),
      .ctr_error_o  (),
      .ecc_event_o  (ecc_event)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // CHECK COUNTS
  int unsigned passed;
  int unsigned failed;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed < 20) $display("FAIL %0t: %s", $time, what);
    end
  endfunction

  // OVERFLOW MODEL
  // IPv6 keys whose top byte is 0xfe hit, with a length and next hop taken
  // from the key. The result follows the query by OVF_CYCLES.
  function automatic hem_ovf_result_t ovf_model(hem_ovf_query_t query);
    hem_ovf_result_t result;
    result = '0;
    if (query.valid && query.key[KEY_W-1-:8] == 8'hfe) begin
      result.hit = 1'b1;
      result.len = LEN_W'(65 + query.key[5:0]);
      result.next_hop = NH_W'(query.key[KEY_W-9-:NH_W]);
    end
    return result;
  endfunction

  hem_ovf_result_t ovf_line[OVF_CYCLES];

  always @(posedge clk) begin
    ovf_line[0] <= ovf_model(ovf_query);
    for (int unsigned i = 1; i < OVF_CYCLES; i++) ovf_line[i] <= ovf_line[i-1];
  end

  assign ovf_result = ovf_line[OVF_CYCLES-1];

  // TABLE MODEL
  hem_node_t    model_node[2][MAX_STAGES][int unsigned];
  hem_root_t    model_root[2][VRFS_USED];
  hem_default_t model_dflt[2][VRFS_USED];
  int unsigned  next_ptr[2][MAX_STAGES];

  // Outcome of the stored root and default words, set where flips are
  // injected into the table writes.
  hem_ecc_e     root_ecc[2][VRFS_USED];
  hem_ecc_e     dflt_ecc[2][VRFS_USED];

  function automatic int unsigned alloc(logic family, int unsigned stage);
    int unsigned ptr;
    ptr = next_ptr[family][stage];
    next_ptr[family][stage]++;
    return ptr;
  endfunction

  function automatic logic [ADDR_W-1:0] tree_key(logic family, logic [KEY_W-1:0] key);
    return family ? ADDR_W'(key[KEY_W-1-:64]) : ADDR_W'(key[31:0]);
  endfunction

  function automatic logic [KEY_W-1:0] request_key(logic family, logic [ADDR_W-1:0] addr);
    logic [KEY_W-1:0] key;
    key = {$urandom, $urandom, $urandom, $urandom};
    if (family) key[KEY_W-1-:64] = addr;
    else key = KEY_W'(addr[31:0]);
    return key;
  endfunction

  function automatic void collect(logic family, int unsigned stage, int unsigned ptr,
                                  ref hem_entry_t entries[$]);
    hem_node_t node;
    node = model_node[family][stage][ptr];
    for (int unsigned e = 0; e < node.count; e++) entries.push_back(node.entries[e]);
    if (stage < LEAF) begin
      for (int unsigned c = 0; c <= node.count; c++) begin
        collect(family, stage + 1, 32'(node.children[c]), entries);
      end
    end
  endfunction

  // Brute force over the whole tree: greatest entry not above {key, code}.
  function automatic hem_probe_rsp_t search(logic family, int unsigned vrf, logic [ADDR_W-1:0] key,
                                            logic [CODE_W-1:0] code);
    hem_probe_rsp_t result;
    hem_entry_t entries[$];
    hem_root_t root;
    logic [ADDR_W+CODE_W-1:0] best;
    result = '0;
    result.valid = 1'b1;
    if (vrf >= VRFS_USED) return result;
    root = model_root[family][vrf];
    if (root_ecc[family][vrf] == ECC_UNCORRECTABLE) begin
      result.error = 1'b1;
      return result;
    end
    result.root_valid = root.valid;
    if (!root.valid) return result;
    if (!has_memory(CFG, family, 32'(root.stage))) begin
      result.error = 1'b1;
      return result;
    end
    collect(family, 32'(root.stage), 32'(root.ptr), entries);
    foreach (entries[i]) begin
      if ({entries[i].addr, entries[i].code} <= {key, code}
          && (!result.cand_valid || {entries[i].addr, entries[i].code} >= best)) begin
        best = {entries[i].addr, entries[i].code};
        result.cand_valid = 1'b1;
        result.cand = entries[i].value;
      end
    end
    return result;
  endfunction

  function automatic hem_rsp_t expected_rsp(hem_req_t request);
    hem_rsp_t        result;
    hem_probe_rsp_t  tree;
    hem_ovf_result_t ovf;
    int unsigned     vrf;
    vrf = int'(request.vrf);
    tree = search(request.family, vrf, tree_key(request.family, request.key), '1);
    ovf = ovf_model('{valid: request.family == FAM_V6, vrf: request.vrf, key: request.key});
    result = '0;
    result.tag = request.tag;
    if (tree.error || (vrf < VRFS_USED && dflt_ecc[request.family][vrf] == ECC_UNCORRECTABLE)) begin
      result.status = RSP_ERROR;
    end else if (ovf.hit) begin
      result.status   = RSP_HIT;
      result.length   = ovf.len;
      result.next_hop = ovf.next_hop;
    end else if (tree.cand_valid && tree.cand.len != 0) begin
      result.status   = RSP_HIT;
      result.length   = LEN_W'(tree.cand.len);
      result.next_hop = tree.cand.next_hop;
    end else if (vrf < VRFS_USED && model_dflt[request.family][vrf].valid) begin
      result.status   = RSP_DEFAULT;
      result.next_hop = model_dflt[request.family][vrf].next_hop;
    end else begin
      result.status = RSP_MISS;
    end
    return result;
  endfunction

  // TREE BUILDING
  // Keys cluster on a few bases so that equal addresses with several codes
  // are common.
  function automatic logic [ADDR_W-1:0] random_addr(logic family);
    logic [ADDR_W-1:0] addr;
    addr = {$urandom, $urandom};
    if ($urandom_range(0, 2) == 0)
      addr = {ADDR_W'($urandom_range(0, 15)) << 28} | ADDR_W'($urandom_range(0, 3));
    if (family == FAM_V4) addr = ADDR_W'(addr[31:0]);
    return addr;
  endfunction

  function automatic hem_entry_t random_entry(logic family, logic [ADDR_W+CODE_W-1:0] sort_key);
    hem_entry_t entry;
    entry = '0;
    {entry.addr, entry.code} = sort_key;
    entry.value.len = $urandom_range(0, 5) == 0 ? '0 :
        CODE_W'($urandom_range(1, key_width(CFG, family)));
    entry.value.next_hop = NH_W'($urandom);
    entry.aux = VALUE_W'($urandom);
    return entry;
  endfunction

  function automatic void sorted_keys(logic family, int unsigned count,
                                      ref logic [ADDR_W+CODE_W-1:0] keys[$]);
    keys.delete();
    while (keys.size() < count) begin
      logic [ADDR_W+CODE_W-1:0] k;
      k = {random_addr(family), CODE_W'($urandom_range(0, key_width(CFG, family)))};
      if (!(k inside {keys})) keys.push_back(k);
    end
    keys.sort();
  endfunction

  // Queued init writes, one per port and cycle.
  hem_mnt_node_t    init_node_q[2][MAX_STAGES][$];
  hem_mnt_root_t    init_root_q[$];
  hem_mnt_default_t init_dflt_q[$];

  function automatic void put_node(logic family, int unsigned stage, int unsigned ptr,
                                   hem_node_t node);
    model_node[family][stage][ptr] = node;
    init_node_q[family][stage].push_back('{op: MNT_WRITE, addr: PTR_W'(ptr), node: node});
  endfunction

  // Tree of one or two levels from sorted keys. Returns the root record.
  function automatic hem_root_t build_tree(logic family, int unsigned height);
    logic [ADDR_W+CODE_W-1:0] keys[$];
    hem_node_t root_node;
    hem_node_t leaf;
    int unsigned max_e;
    int unsigned leaves;
    int unsigned sizes[$];
    int unsigned total;
    int unsigned k;
    hem_root_t root;
    max_e = max_entries(CFG, family);
    root_node = '0;
    if (height == 1) begin
      sorted_keys(family, $urandom_range(1, max_e), keys);
      root_node.count = COUNT_W'(keys.size());
      foreach (keys[i]) root_node.entries[i] = random_entry(family, keys[i]);
      root = '{valid: 1'b1, stage: STAGE_W'(LEAF), ptr: PTR_W'(alloc(family, LEAF))};
      put_node(family, LEAF, 32'(root.ptr), root_node);
      return root;
    end
    leaves = $urandom_range(2, max_e + 1);
    total  = leaves - 1;
    for (int unsigned l = 0; l < leaves; l++) begin
      sizes.push_back($urandom_range(1, max_e));
      total += sizes[l];
    end
    sorted_keys(family, total, keys);
    root = '{valid: 1'b1, stage: STAGE_W'(LEAF - 1), ptr: PTR_W'(alloc(family, LEAF - 1))};
    root_node.count = COUNT_W'(leaves - 1);
    k = 0;
    for (int unsigned l = 0; l < leaves; l++) begin
      leaf = '0;
      leaf.count = COUNT_W'(sizes[l]);
      for (int unsigned e = 0; e < sizes[l]; e++) leaf.entries[e] = random_entry(family, keys[k++]);
      root_node.children[l] = PTR_W'(alloc(family, LEAF));
      put_node(family, LEAF, 32'(root_node.children[l]), leaf);
      if (l < leaves - 1) root_node.entries[l] = random_entry(family, keys[k++]);
    end
    put_node(family, LEAF - 1, 32'(root.ptr), root_node);
    return root;
  endfunction

  // Second tree of VRF 7, swapped in and out by root writes during traffic.
  hem_root_t spare_root[2];

  function automatic void build_tables();
    for (int unsigned f = 0; f < 2; f++) begin
      for (int unsigned v = 0; v < VRFS_USED; v++) begin
        model_root[f][v] = '0;
        model_dflt[f][v] = '0;
      end
      // VRF 0 and 1: one leaf root. VRF 2, 5 and 7: two levels. VRF 3 and 4:
      // no tree, with and without a default. VRF 6: for IPv4 a root in a
      // stage without an IPv4 memory, for IPv6 an empty leaf root.
      model_root[f][0] = build_tree(1'(f), 1);
      model_root[f][1] = build_tree(1'(f), 1);
      model_root[f][2] = build_tree(1'(f), 2);
      model_root[f][5] = build_tree(1'(f), 2);
      model_root[f][7] = build_tree(1'(f), 2);
      spare_root[f] = build_tree(1'(f), 2);
      model_root[f][6] = '{valid: 1'b1, stage: STAGE_W'(LEAF), ptr: PTR_W'(alloc(1'(f), LEAF))};
      put_node(1'(f), LEAF, 32'(model_root[f][6].ptr), '0);
      if (f == 0) model_root[f][6].stage = STAGE_W'(1);
      model_dflt[f][1] = '{valid: 1'b1, next_hop: NH_W'($urandom)};
      model_dflt[f][3] = '{valid: 1'b1, next_hop: NH_W'($urandom)};
      model_dflt[f][5] = '{valid: 1'b1, next_hop: NH_W'($urandom)};
      for (int unsigned v = 0; v < VRFS_USED; v++) begin
        init_root_q.push_back('{op: MNT_WRITE, family: 1'(f), vrf: VRF_W'(v),
                              root: model_root[f][v]});
        init_dflt_q.push_back('{op: MNT_WRITE, family: 1'(f), vrf: VRF_W'(v),
                              dflt: model_dflt[f][v]});
      end
    end
  endfunction

  // The node ports are cleared one at a time, as one fill of the whole array
  // is too wide for some simulators.
  task automatic clear_node_ports();
    for (int unsigned f = 0; f < 2; f++) begin
      for (int unsigned s = 0; s < MAX_STAGES; s++) mnt_node[f][s] = '0;
    end
  endtask

  // RUNTIME MAINTENANCE
  // Ops of a wave are scheduled at their memory's slot cycle. The model takes
  // them at the wave's slot-0 cycle, which is what every lookup must see.
  hem_mnt_root_t    sched_root[int unsigned];
  hem_mnt_default_t sched_dflt[int unsigned];
  hem_mnt_node_t    sched_node[2][MAX_STAGES][int unsigned];

  typedef struct {
    int unsigned   due;
    hem_tap_node_t tap;
  } tap_expect_t;

  tap_expect_t    expect_node_tap[2]            [MAX_STAGES][$];
  int unsigned    expect_root_due[$];
  hem_root_t      expect_root_tap[$];
  hem_ecc_e       expect_root_ecc[$];
  int unsigned    expect_dflt_due[$];
  hem_default_t   expect_dflt_tap[$];
  hem_ecc_e       expect_dflt_ecc[$];
  int unsigned    table_reads;
  hem_probe_rsp_t expect_probe   [int unsigned];
  hem_rsp_t       expect_rsp     [int unsigned];
  hem_req_t       expect_req     [int unsigned];

  int unsigned    cycle;
  int unsigned    waves_probe;
  int unsigned    siblings_right;
  int unsigned    siblings_left;
  int unsigned    waves_mnt;

  task automatic plan_probe_wave(int unsigned wave);
    hem_probe_t   p;
    hem_root_t    root;
    hem_node_t    node;
    int unsigned  ptr;
    int unsigned  vrf;
    logic [COUNT_W:0] rank;
    logic [ADDR_W-1:0] key;
    hem_entry_t   entries[$];

    p = '0;
    p.valid = 1'b1;
    p.family = ($urandom_range(0, 1) == 1);
    vrf = $urandom_range(0, VRFS_USED - 1);
    p.vrf = VRF_W'(vrf);
    p.code = CODE_W'($urandom);
    root = model_root[p.family][vrf];
    key = random_addr(p.family);
    if (root.valid && has_memory(CFG, p.family, 32'(root.stage)) && $urandom_range(0, 2) != 0) begin
      collect(p.family, 32'(root.stage), 32'(root.ptr), entries);
      if (entries.size() != 0) key = entries[$urandom_range(0, entries.size()-1)].addr;
    end
    p.key = request_key(p.family, key);
    p.sibling = $urandom_range(0, 2) == 0;
    probe = p;

    // A sibling probe gives no answer.
    if (!p.sibling) expect_probe[wave+PROBE_CYCLE] = search(p.family, vrf, key, p.code);
    expect_root_due.push_back(wave + PROBE_CYCLE + 1);
    expect_root_tap.push_back(root);
    expect_root_ecc.push_back(root_ecc[p.family][vrf]);
    expect_dflt_due.push_back(wave + PROBE_CYCLE + 2);
    expect_dflt_tap.push_back(model_dflt[p.family][vrf]);
    expect_dflt_ecc.push_back(dflt_ecc[p.family][vrf]);

    // The path read by the probe, for the taps.
    if (root.valid && root_ecc[p.family][vrf] != ECC_UNCORRECTABLE
        && has_memory(CFG, p.family, 32'(root.stage))) begin
      // A sibling probe takes the neighbouring child above the leaf, the
      // right one unless the ranked child is the last, and reads no leaf
      // when the root is a leaf.
      ptr = 32'(root.ptr);
      for (int unsigned s = 32'(root.stage); s < CFG.stages; s++) begin
        if (p.sibling && s == LEAF && 32'(root.stage) == LEAF) break;
        node = model_node[p.family][s][ptr];
        expect_node_tap[p.family][s].push_back(
            '{due: wave + PROBE_CYCLE, tap: '{valid: 1'b1, wave: '0, ecc: ECC_CLEAN, ptr: PTR_W'(ptr), node: node}});
        rank = node_rank(node, key, p.code);
        ptr  = 32'(node.children[rank]);
        if (p.sibling && s == LEAF - 1) begin
          if (node.count == 0) break;
          ptr = 32'(rank < (COUNT_W + 1)'(node.count) ? node.children[rank+1] : node.children[rank-1]);
          if (rank < (COUNT_W + 1)'(node.count)) siblings_right++;
          else siblings_left++;
        end
      end
    end
    waves_probe++;
  endtask

  task automatic plan_mnt_wave(int unsigned wave);
    int unsigned f;
    int unsigned s;
    int unsigned vrf;
    int unsigned keys [$];
    hem_node_t   node;
    hem_root_t   swap;

    // Default entry rewrite.
    if ($urandom_range(0, 1) == 0) begin
      f = $urandom_range(0, 1);
      vrf = $urandom_range(0, VRFS_USED - 1);
      model_dflt[f][vrf] = '{valid: $urandom_range(0, 3) != 0, next_hop: NH_W'($urandom)};
      dflt_ecc[f][vrf] = ECC_CLEAN;
      sched_dflt[wave+off_default(CFG)] = '{op: MNT_WRITE, family: 1'(f), vrf: VRF_W'(vrf),
                                            dflt: model_dflt[f][vrf]};
    end else if ($urandom_range(0, 1) == 0) begin
      f = $urandom_range(0, 1);
      vrf = $urandom_range(0, VRFS_USED - 1);
      sched_dflt[wave+off_default(CFG)] = '{op: MNT_READ, family: 1'(f), vrf: VRF_W'(vrf),
                                            dflt: hem_default_t'($urandom)};
      expect_dflt_due.push_back(wave + PROBE_CYCLE + 2);
      expect_dflt_tap.push_back(model_dflt[f][vrf]);
      expect_dflt_ecc.push_back(dflt_ecc[f][vrf]);
      table_reads++;
    end

    // Root swap of VRF 7 between its two trees.
    if ($urandom_range(0, 2) == 0) begin
      f = $urandom_range(0, 1);
      swap = model_root[f][7];
      model_root[f][7] = spare_root[f];
      spare_root[f] = swap;
      sched_root[wave+OFF_ROOT] = '{
          op: MNT_WRITE,
          family: 1'(f),
          vrf: 7,
          root: model_root[f][7]
      };
    end else if ($urandom_range(0, 1) == 0) begin
      f = $urandom_range(0, 1);
      vrf = $urandom_range(0, VRFS_USED - 1);
      sched_root[wave+OFF_ROOT] = '{
          op: MNT_READ,
          family: 1'(f),
          vrf: VRF_W'(vrf),
          root: hem_root_t'($urandom)
      };
      expect_root_due.push_back(wave + PROBE_CYCLE + 1);
      expect_root_tap.push_back(model_root[f][vrf]);
      expect_root_ecc.push_back(root_ecc[f][vrf]);
      table_reads++;
    end

    // Read of a live node, or a rewrite of the values in a leaf.
    f = $urandom_range(0, 1);
    s = $urandom_range(LEAF - 1, LEAF);
    keys.delete();
    foreach (model_node[f][s][ptr]) keys.push_back(ptr);
    if (keys.size() != 0) begin
      int unsigned ptr;
      ptr  = keys[$urandom_range(0, keys.size()-1)];
      node = model_node[f][s][ptr];
      if (s == LEAF && $urandom_range(0, 1) == 0) begin
        for (int unsigned e = 0; e < node.count; e++) begin
          node.entries[e].value.next_hop = NH_W'($urandom);
        end
        model_node[f][s][ptr] = node;
        sched_node[f][s][wave+off_stage(s)] = '{op: MNT_WRITE, addr: PTR_W'(ptr), node: node};
      end else begin
        sched_node[f][s][wave+off_stage(s)] = '{op: MNT_READ, addr: PTR_W'(ptr),
                                                node: hem_node_t'({$urandom, $urandom})};
        expect_node_tap[f][s].push_back('{due: wave + PROBE_CYCLE,
                                        tap: '{valid: 1'b1, wave: '0, ecc: ECC_CLEAN, ptr: PTR_W'(ptr), node: node}});
      end
    end
    waves_mnt++;
  endtask

  // ECC EVENTS
  // Events of the root and default tables are counted, by outcome, against
  // the lookups that read a flipped word. A table write in flight may change
  // the word after the lookup was accepted, so single events are not matched.
  int unsigned events_expected[2][3];  // root, default; by outcome
  int unsigned events_seen[2][3];

  function automatic void count_events(hem_req_t request);
    int unsigned vrf;
    vrf = int'(request.vrf);
    if (vrf >= VRFS_USED) return;
    if (root_ecc[request.family][vrf] != ECC_CLEAN) begin
      events_expected[0][root_ecc[request.family][vrf]]++;
    end
    if (dflt_ecc[request.family][vrf] != ECC_CLEAN) begin
      events_expected[1][dflt_ecc[request.family][vrf]]++;
    end
  endfunction

  always @(negedge clk) begin
    #2;
    if (rst_n) begin
      for (int unsigned e = 0; e < ECC_EVENTS; e++) begin
        if (ecc_event[e].valid !== 1'b1) continue;
        if (e == ECC_EVENT_ROOT) begin
          check(ecc_event[e].source == ECC_SRC_ROOT && ecc_event[e].word < PTR_W'(2 * CFG.vrfs)
                && ecc_event[e].ecc != ECC_CLEAN, $sformatf("root event %p", ecc_event[e]));
          events_seen[0][ecc_event[e].ecc]++;
        end else if (e == ECC_EVENT_DEFAULT) begin
          check(ecc_event[e].source == ECC_SRC_DEFAULT && ecc_event[e].word < PTR_W'(2 * CFG.vrfs)
                && ecc_event[e].ecc != ECC_CLEAN, $sformatf("default event %p", ecc_event[e]));
          events_seen[1][ecc_event[e].ecc]++;
        end else begin
          check(1'b0, $sformatf("event of stage %0d without flips: %p", e, ecc_event[e]));
        end
      end
    end
  end

  // FLIP INJECTION
  // The table write data is forced to the encoded word with the chosen bits
  // flipped for one write cycle.
  localparam int unsigned ROOT_WORD_W = $bits(hem_root_t) + secded_check_w($bits(hem_root_t));
  localparam int unsigned DFLT_WORD_W = $bits(hem_default_t) + secded_check_w($bits(hem_default_t));

  logic [ROOT_WORD_W-1:0] root_forced;
  logic [DFLT_WORD_W-1:0] dflt_forced;

  function automatic void pick_flips(int unsigned width, int unsigned flips, output int unsigned bits[$]);
    int unsigned b;
    bits.delete();
    while (bits.size() < flips) begin
      b = $urandom_range(0, width - 1);
      if (!(b inside {bits})) bits.push_back(b);
    end
  endfunction

  task automatic flip_root(int unsigned flips);
    int unsigned bits[$];
    pick_flips(ROOT_WORD_W, flips, bits);
    #1;
    root_forced = u_dut.u_ingress.u_root_table.wdata_i;
    foreach (bits[i]) root_forced[bits[i]] = ~root_forced[bits[i]];
    force u_dut.u_ingress.u_root_table.wdata_i = root_forced;
    fork
      begin
        @(posedge clk);
        #1;
        release u_dut.u_ingress.u_root_table.wdata_i;
      end
    join_none
  endtask

  task automatic flip_default(int unsigned flips);
    int unsigned bits[$];
    pick_flips(DFLT_WORD_W, flips, bits);
    #1;
    dflt_forced = u_dut.u_result.u_default_table.wdata_i;
    foreach (bits[i]) dflt_forced[bits[i]] = ~dflt_forced[bits[i]];
    force u_dut.u_result.u_default_table.wdata_i = dflt_forced;
    fork
      begin
        @(posedge clk);
        #1;
        release u_dut.u_result.u_default_table.wdata_i;
      end
    join_none
  endtask

  // TAP CHECKS
  // Checks sample after the drivers of the same negedge have settled.
  always @(negedge clk) begin
    #2;
    if (rst_n) begin
      for (int unsigned f = 0; f < 2; f++) begin
        for (int unsigned s = 0; s < MAX_STAGES; s++) begin
          if (tap_node[f][s].valid) begin
            if (expect_node_tap[f][s].size() == 0) begin
              check(1'b0, $sformatf("unexpected node tap family %0d stage %0d", f, s));
            end else begin
              check(tap_node[f][s] === expect_node_tap[f][s][0].tap, $sformatf(
                    "node tap family %0d stage %0d ptr %0d", f, s, tap_node[f][s].ptr));
              void'(expect_node_tap[f][s].pop_front());
            end
          end else if (expect_node_tap[f][s].size() != 0
                       && expect_node_tap[f][s][0].due <= cycle) begin
            check(1'b0, $sformatf("node tap family %0d stage %0d missing", f, s));
            void'(expect_node_tap[f][s].pop_front());
          end
        end
      end
      // The record of an uncorrectable word is not defined.
      if (tap_root.valid) begin
        check(expect_root_tap.size() != 0 && tap_root.ecc === expect_root_ecc[0]
              && (tap_root.ecc == ECC_UNCORRECTABLE || tap_root.root === expect_root_tap[0]),
              $sformatf("root tap: got %p", tap_root));
        void'(expect_root_tap.pop_front());
        void'(expect_root_ecc.pop_front());
        void'(expect_root_due.pop_front());
      end else if (expect_root_due.size() != 0 && expect_root_due[0] <= cycle) begin
        check(1'b0, "root tap missing");
        void'(expect_root_tap.pop_front());
        void'(expect_root_ecc.pop_front());
        void'(expect_root_due.pop_front());
      end
      if (tap_default.valid) begin
        check(expect_dflt_tap.size() != 0 && tap_default.ecc === expect_dflt_ecc[0]
              && (tap_default.ecc == ECC_UNCORRECTABLE || tap_default.dflt === expect_dflt_tap[0]),
              $sformatf("default tap: got %p", tap_default));
        void'(expect_dflt_tap.pop_front());
        void'(expect_dflt_ecc.pop_front());
        void'(expect_dflt_due.pop_front());
      end else if (expect_dflt_due.size() != 0 && expect_dflt_due[0] <= cycle) begin
        check(1'b0, "default tap missing");
        void'(expect_dflt_tap.pop_front());
        void'(expect_dflt_ecc.pop_front());
        void'(expect_dflt_due.pop_front());
      end
      if (probe_rsp.valid || expect_probe.exists(cycle)) begin
        check(expect_probe.exists(cycle) && probe_rsp === expect_probe[cycle], $sformatf(
              "probe response cycle %0d: got %p", cycle, probe_rsp));
        expect_probe.delete(cycle);
      end
    end
  end

  // RESPONSE AND READY CHECKS
  int unsigned frame_start;
  int unsigned responses;
  int unsigned status_seen [4];

  always @(negedge clk) begin
    #2;
    if (rst_n) begin
      check(slot == SLOT_W'((cycle - frame_start) % CFG.frame_len), "frame slot");
      check(req_ready == (init_done && slot != 0), $sformatf(
            "ready %0d with init_done %0d slot %0d", req_ready, init_done, slot));
      if (expect_rsp.exists(cycle)) begin
        check(rsp_valid === 1'b1 && rsp === expect_rsp[cycle], $sformatf(
              "response cycle %0d: got %0d %p expected %p for %p",
              cycle,
              rsp_valid,
              rsp,
              expect_rsp[cycle],
              expect_req[cycle]
              ));
        status_seen[expect_rsp[cycle].status]++;
        responses++;
        expect_rsp.delete(cycle);
      end else begin
        check(rsp_valid === 1'b0, $sformatf("response without a request, cycle %0d", cycle));
      end
    end else if (cycle > 0) begin
      check(req_ready === 1'b0 && rsp_valid === 1'b0, $sformatf(
            "ready %b or response %b in reset", req_ready, rsp_valid));
    end
  end

  always @(posedge clk) cycle <= cycle + 1;

  // DRIVERS
  int unsigned accepted;
  int unsigned full_start;
  int unsigned offered;
  bit          holding;

  // One cycle of traffic, presented at the negedge.
  task automatic drive_request(int unsigned busy_pct);
    hem_req_t r;
    int unsigned vrf;
    logic [ADDR_W-1:0] key;
    hem_entry_t entries[$];
    #1;
    if (!holding) begin
      req_valid = $urandom_range(0, 99) < busy_pct;
      r = '0;
      r.tag = TAG_W'($urandom);
      r.family = ($urandom_range(0, 1) == 1);
      vrf = $urandom_range(0, VRFS_USED - 1);
      if ($urandom_range(0, 15) == 0) vrf = $urandom_range(0, CFG.vrfs - 1);
      r.vrf = VRF_W'(vrf);
      key   = random_addr(r.family);
      if (vrf < VRFS_USED && model_root[r.family][vrf].valid && has_memory(
              CFG, r.family, 32'(model_root[r.family][vrf].stage)
          ) && $urandom_range(
              0, 1
          ) == 0) begin
        collect(r.family, 32'(model_root[r.family][vrf].stage), 32'(model_root[r.family][vrf].ptr),
                entries);
        if (entries.size() != 0) key = entries[$urandom_range(0, entries.size()-1)].addr;
        if ($urandom_range(0, 2) == 0) key = key - 1;
        if (r.family == FAM_V4) key = ADDR_W'(key[31:0]);
      end
      r.key = request_key(r.family, key);
      if (r.family == FAM_V6 && $urandom_range(0, 7) == 0) r.key[KEY_W-1-:8] = 8'hfe;
      req = r;
    end
    if (req_valid) offered++;
    if (req_valid && req_ready) begin
      count_events(req);
      expect_rsp[cycle+LATENCY] = expected_rsp(req);
      expect_req[cycle+LATENCY] = req;
      accepted++;
      holding = 1'b0;
    end else begin
      holding = req_valid;
    end
  endtask

  task automatic drive_maintenance();
    mnt_root = sched_root.exists(cycle) ? sched_root[cycle] : '0;
    mnt_default = sched_dflt.exists(cycle) ? sched_dflt[cycle] : '0;
    for (int unsigned f = 0; f < 2; f++) begin
      for (int unsigned s = 0; s < MAX_STAGES; s++) begin
        mnt_node[f][s] = sched_node[f][s].exists(cycle) ? sched_node[f][s][cycle] : '0;
        sched_node[f][s].delete(cycle);
      end
    end
    sched_root.delete(cycle);
    sched_dflt.delete(cycle);
  endtask

  // Every word of every memory is written while init_done is low, the tables
  // first and the trees after them.
  task automatic run_init();
    int unsigned words;
    int unsigned busy;
    init_done = 1'b0;
    words = 0;
    for (int unsigned f = 0; f < 2; f++) begin
      for (int unsigned s = 0; s < CFG.stages; s++) begin
        if (has_memory(CFG, 1'(f), s) && depth(CFG, 1'(f), s) > words) words = depth(CFG, 1'(f), s);
      end
    end
    busy = 1;
    for (int unsigned w = 0; w < words || busy != 0; w++) begin
      @(negedge clk);
      drive_request(50);
      busy = 0;
      mnt_root = '0;
      mnt_default = '0;
      if (w < 2 * CFG.vrfs) begin
        mnt_root = '{
            op: MNT_WRITE,
            family: 1'(w / CFG.vrfs),
            vrf: VRF_W'(w % CFG.vrfs),
            root: '0
        };
        mnt_default = '{
            op: MNT_WRITE,
            family: 1'(w / CFG.vrfs),
            vrf: VRF_W'(w % CFG.vrfs),
            dflt: '0
        };
      end else if (init_root_q.size() != 0) begin
        mnt_root = init_root_q.pop_front();
        mnt_default = init_dflt_q.pop_front();
      end
      for (int unsigned f = 0; f < 2; f++) begin
        for (int unsigned s = 0; s < MAX_STAGES; s++) begin
          mnt_node[f][s] = '0;
          if (!has_memory(CFG, 1'(f), s)) continue;
          if (w < depth(CFG, 1'(f), s)) begin
            mnt_node[f][s] = '{op: MNT_WRITE, addr: PTR_W'(w), node: '0};
          end else if (init_node_q[f][s].size() != 0) begin
            mnt_node[f][s] = init_node_q[f][s].pop_front();
          end
        end
      end
      busy = init_root_q.size();
      for (int unsigned f = 0; f < 2; f++) begin
        for (int unsigned s = 0; s < MAX_STAGES; s++) busy += init_node_q[f][s].size();
      end
    end
    @(negedge clk);
    mnt_root = '0;
    mnt_default = '0;
    clear_node_ports();
    check(accepted == 0, "request accepted during init");
  endtask

  // Traffic with probe and maintenance waves. busy_pct of 100 keeps the
  // request valid every cycle.
  task automatic run_traffic(int unsigned cycles, int unsigned busy_pct);
    for (int unsigned n = 0; n < cycles; n++) begin
      @(negedge clk);
      probe = '0;
      if (slot == 0) begin
        if ($urandom_range(0, 1) == 0) plan_probe_wave(cycle);
        else plan_mnt_wave(cycle);
      end
      drive_maintenance();
      drive_request(busy_pct);
    end
  endtask

  task automatic drain();
    @(negedge clk);
    req_valid = 1'b0;
    holding = 1'b0;
    probe = '0;
    drive_maintenance();
    repeat (LATENCY + 4) begin
      @(negedge clk);
      drive_maintenance();
    end
  endtask

  // MAIN
  initial begin
    passed = 0;
    failed = 0;
    cycle = 0;
    accepted = 0;
    offered = 0;
    responses = 0;
    holding = 1'b0;
    waves_probe = 0;
    siblings_right = 0;
    siblings_left = 0;
    waves_mnt = 0;
    foreach (status_seen[i]) status_seen[i] = 0;
    table_reads = 0;
    for (int unsigned f = 0; f < 2; f++) begin
      for (int unsigned v = 0; v < VRFS_USED; v++) begin
        root_ecc[f][v] = ECC_CLEAN;
        dflt_ecc[f][v] = ECC_CLEAN;
      end
    end
    for (int unsigned t = 0; t < 2; t++) begin
      for (int unsigned o = 0; o < 3; o++) begin
        events_expected[t][o] = 0;
        events_seen[t][o] = 0;
      end
    end
    for (int unsigned f = 0; f < 2; f++)
    for (int unsigned s = 0; s < MAX_STAGES; s++) next_ptr[f][s] = 0;
    rst_n = 1'b0;
    init_done = 1'b0;
    req_valid = 1'b0;
    req = '0;
    probe = '0;
    mnt_root = '0;
    mnt_default = '0;
    clear_node_ports();
    build_tables();

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    frame_start = cycle;
    run_init();

    // A request is offered in the first cycle that init is done.
    @(negedge clk);
    while (slot == 0) @(negedge clk);
    init_done = 1'b1;
    holding   = 1'b0;
    drive_request(100);
    check(accepted == 1, "request in the first cycle after init");

    run_traffic(TRAFFIC_CYCLES / 2, 70);
    // Full load: the lane takes exactly the nine cycles of ten that are not slot 0.
    full_start = accepted;
    run_traffic(TRAFFIC_CYCLES / 2, 100);
    check(accepted - full_start == TRAFFIC_CYCLES / 2 * 9 / 10, $sformatf(
          "accepted %0d in %0d cycles at full load", accepted - full_start, TRAFFIC_CYCLES / 2));

    // Reset in mid-traffic: lookups in flight are dropped, and after the
    // release the lane takes a request in its first ready cycle.
    @(negedge clk);
    rst_n = 1'b0;
    init_done = 1'b0;
    req_valid = 1'b1;
    expect_rsp.delete();
    expect_probe.delete();
    sched_root.delete();
    sched_dflt.delete();
    for (int unsigned f = 0; f < 2; f++) begin
      for (int unsigned s = 0; s < MAX_STAGES; s++) begin
        sched_node[f][s].delete();
        expect_node_tap[f][s].delete();
      end
    end
    expect_root_due.delete();
    expect_root_tap.delete();
    expect_root_ecc.delete();
    expect_dflt_due.delete();
    expect_dflt_tap.delete();
    expect_dflt_ecc.delete();
    probe = '0;
    mnt_root = '0;
    mnt_default = '0;
    clear_node_ports();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    frame_start = cycle;
    // The maintenance waves of the dropped frames reached the model only if
    // their ops were made, so the tables are written again before traffic.
    run_init_tables();
    init_done = 1'b1;
    holding   = 1'b0;
    while (slot == 0) begin
      @(negedge clk);
    end
    drive_request(100);
    run_traffic(2000, 80);
    drain();

    check(
        responses > 0 && status_seen[RSP_HIT] > 0 && status_seen[RSP_MISS] > 0
          && status_seen[RSP_DEFAULT] > 0 && status_seen[RSP_ERROR] > 0,
        $sformatf(
        "outcomes hit %0d miss %0d default %0d error %0d",
        status_seen[RSP_HIT],
        status_seen[RSP_MISS],
        status_seen[RSP_DEFAULT],
        status_seen[RSP_ERROR]
        ));
    check(expect_rsp.size() == 0, "responses outstanding at the end");
    check(table_reads > 0, "no maintenance read of the root or default table");
    for (int unsigned t = 0; t < 2; t++) begin
      for (int unsigned o = 1; o < 3; o++) begin
        check(events_seen[t][o] == events_expected[t][o] && events_expected[t][o] > 0, $sformatf(
              "%s events of outcome %0d: %0d seen, %0d expected", t == 0 ? "root" : "default", o,
              events_seen[t][o], events_expected[t][o]));
      end
    end
    check(siblings_right > 10 && siblings_left > 10, $sformatf(
          "too few sibling probes: %0d right, %0d left", siblings_right, siblings_left));
    $display("lane: %0d lookups, %0d probe waves, %0d maintenance waves", responses, waves_probe,
             waves_mnt);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "lane: %0d checks failed", failed);
    $finish;
  end

  // Rewrite the root and default tables and every tree node from the model.
  // Flipped table words after the reset: IPv4 VRF 5 root with two flips and
  // IPv6 VRF 5 root with one, IPv4 VRF 1 default with one and IPv6 VRF 3
  // default with two.
  task automatic run_init_tables();
    hem_mnt_node_t ops  [2][MAX_STAGES][$];
    int unsigned   busy;
    int unsigned   root_flips[2][VRFS_USED];
    int unsigned   dflt_flips[2][VRFS_USED];
    for (int unsigned f = 0; f < 2; f++) begin
      for (int unsigned v = 0; v < VRFS_USED; v++) begin
        root_flips[f][v] = 0;
        dflt_flips[f][v] = 0;
      end
    end
    root_flips[0][5] = 2;
    root_flips[1][5] = 1;
    dflt_flips[0][1] = 1;
    dflt_flips[1][3] = 2;
    for (int unsigned f = 0; f < 2; f++) begin
      for (int unsigned s = 0; s < MAX_STAGES; s++) begin
        foreach (model_node[f][s][ptr]) begin
          ops[f][s].push_back('{op: MNT_WRITE, addr: PTR_W'(ptr), node: model_node[f][s][ptr]});
        end
      end
    end
    busy = 1;
    for (int unsigned n = 0; n < 2 * VRFS_USED || busy != 0; n++) begin
      @(negedge clk);
      drive_request(50);
      busy = 0;
      mnt_root = '0;
      mnt_default = '0;
      if (n < 2 * VRFS_USED) begin
        mnt_root = '{
            op: MNT_WRITE,
            family: 1'(n / VRFS_USED),
            vrf: VRF_W'(n % VRFS_USED),
            root: model_root[n/VRFS_USED][n%VRFS_USED]
        };
        mnt_default = '{
            op: MNT_WRITE,
            family: 1'(n / VRFS_USED),
            vrf: VRF_W'(n % VRFS_USED),
            dflt: model_dflt[n/VRFS_USED][n%VRFS_USED]
        };
        root_ecc[n/VRFS_USED][n%VRFS_USED] = flip_outcome(root_flips[n/VRFS_USED][n%VRFS_USED]);
        dflt_ecc[n/VRFS_USED][n%VRFS_USED] = flip_outcome(dflt_flips[n/VRFS_USED][n%VRFS_USED]);
        if (root_flips[n/VRFS_USED][n%VRFS_USED] != 0) begin
          flip_root(root_flips[n/VRFS_USED][n%VRFS_USED]);
        end
        if (dflt_flips[n/VRFS_USED][n%VRFS_USED] != 0) begin
          flip_default(dflt_flips[n/VRFS_USED][n%VRFS_USED]);
        end
      end
      for (int unsigned f = 0; f < 2; f++) begin
        for (int unsigned s = 0; s < MAX_STAGES; s++) begin
          mnt_node[f][s] = '0;
          if (ops[f][s].size() != 0) mnt_node[f][s] = ops[f][s].pop_front();
        end
      end
      busy = 0;
      for (int unsigned f = 0; f < 2; f++) begin
        for (int unsigned s = 0; s < MAX_STAGES; s++) busy += ops[f][s].size();
      end
    end
    @(negedge clk);
    mnt_root = '0;
    mnt_default = '0;
    clear_node_ports();
    // Init lasts at least one cycle per VRF, the time the lane's counters take
    // to zero their words. Whole frames keep the phase of the traffic.
    repeat ((CFG.vrfs + CFG.frame_len - 1) / CFG.frame_len * CFG.frame_len) @(negedge clk);
    check(accepted_before_ready(), "request accepted before init done");
  endtask

  function automatic hem_ecc_e flip_outcome(int unsigned flips);
    return flips == 0 ? ECC_CLEAN : flips == 1 ? ECC_CORRECTED : ECC_UNCORRECTABLE;
  endfunction

  function automatic bit accepted_before_ready();
    return expect_rsp.size() == 0;
  endfunction

  // WATCHDOG
  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "lane: watchdog expired");
  end

endmodule
