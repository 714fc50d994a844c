  // ENTRY VALUES
  // After a command of a VRF has completed, and while no other command of
  // it runs, every entry of its tree must carry the value in force at its
  // address, and every start entry the route that covers it. Both come from
  // the model's route list, tree routes only.
  longint unsigned values_checked = 0;

  function automatic addr_t entry_address(logic family, logic [ADDR_W-1:0] tree_addr);
    if (family == FAM_V6) return {tree_addr, 64'd0};
    return {tree_addr[31:0], 96'd0};
  endfunction

  // Longest tree route of the table that contains the address and is
  // shorter than the given length.
  function automatic hem_value_t tree_value(hem_ref_table t, addr_t address,
                                            int unsigned shorter_than);
    logic [NH_W-1:0] found[route_key_t];
    hem_value_t best = '0;
    t.matching(address, found);
    foreach (found[key]) begin
      int unsigned len = int'(key[LEN_W+127:128]);
      if (!is_tree_route(t.family, len) || len >= shorter_than) continue;
      if (len > int'(best.len)) begin
        best.len = CODE_W'(len);
        best.next_hop = found[key];
      end
    end
    return best;
  endfunction

  function automatic bit same_value(hem_value_t seen, hem_value_t want);
    if (want.len == 0) return seen.len == 0;
    return seen == want;
  endfunction

  function automatic string value_str(hem_value_t value);
    return $sformatf("(len %0d, next hop 0x%05h)", value.len, value.next_hop);
  endfunction

  function automatic int check_node_values(hem_ref_table t, string name, int unsigned stage,
                                           int unsigned ptr, int budget);
    hem_node_t node = mirror_node(0, t.family, stage, ptr);
    int bad = 0;
    if ($isunknown(node.count)) return 0;
    for (int unsigned i = 0; i < int'(node.count) && i < MAX_ENTRIES; i++) begin
      hem_entry_t entry = node.entries[i];
      addr_t address = entry_address(t.family, entry.addr);
      hem_value_t want = tree_value(t, address, 129);
      values_checked++;
      if (!same_value(entry.value, want)) begin
        if (bad < budget) begin
          fail($sformatf(
               "values: %s %s entry {0x%0h, %0d} holds %s, the routes give %s",
               name,
               node_text(
                   t.family, stage, ptr
               ),
               entry.addr,
               entry.code,
               value_str(
                   entry.value
               ),
               value_str(
                   want
               )
               ));
        end
        bad++;
      end
      if (entry.code != 0) begin
        hem_value_t covering = tree_value(t, address, int'(entry.code));
        if (!same_value(entry.aux, covering)) begin
          if (bad < budget) begin
            fail($sformatf(
                 "values: %s %s start entry {0x%0h, %0d} covered by %s, the routes give %s",
                 name,
                 node_text(
                     t.family, stage, ptr
                 ),
                 entry.addr,
                 entry.code,
                 value_str(
                     entry.aux
                 ),
                 value_str(
                     covering
                 )
                 ));
          end
          bad++;
        end
      end
    end
    if (stage < LAST_STAGE && node.count != 0) begin
      for (int unsigned i = 0; i <= int'(node.count) && i < MAX_CHILDREN; i++) begin
        bad += check_node_values(t, name, stage + 1, int'(node.children[i]), budget - bad);
      end
    end
    return bad;
  endfunction

  // Call after check_tree has found the structure sound.
  function automatic void check_values(int unsigned vrf, logic family);
    hem_root_t    root = mirror_root(0, vrf, family);
    hem_ref_table t = model.get_table(vrf, family);
    string        name = $sformatf("vrf %0d %s", vrf, family ? "IPv6" : "IPv4");
    int           bad;
    if (root.valid !== 1'b1) return;
    bad = check_node_values(t, name, int'(root.stage), int'(root.ptr), 3);
    if (bad == 0) pass();
    else note($sformatf("values: %s has %0d wrong values or covering routes", name, bad));
  endfunction

  // Structure, entry count and values of one table.
  task automatic check_table(int unsigned vrf, logic family);
    tree_shape_t shape;
    check_tree(vrf, family, shape);
    if (shape.valid) check_values(vrf, family);
  endtask

  // WALK TRAFFIC
  // While on, both lanes are kept full with lookups: half of them keys
  // inside the listed ranges, where a walk rewrites values, and half the
  // generator's keys on the traffic VRFs.
  typedef struct {
    int unsigned vrf;
    logic        family;
    addr_t       prefix;
    int unsigned len;
  } hot_range_t;

  bit         walk_traffic_on = 1'b0;
  hot_range_t hot_ranges             [$];

  function automatic hem_req_t hot_req(int unsigned lane);
    hot_range_t range;
    addr_t      address;
    addr_t      span;
    if (hot_ranges.size() == 0 || $urandom_range(1) == 0) return gen.random_req(lane);
    range   = hot_ranges[$urandom_range(hot_ranges.size() - 1)];
    span    = ~len_mask(range.len) & len_mask(family_bits(range.family));
    address = (range.prefix & len_mask(range.len)) | (gen.random_address(range.family) & span);
    case ($urandom_range(
        7
    ))
      0: address = range.prefix & len_mask(range.len);
      1: address = route_end(range.family, range.prefix, range.len);
      2: address = (range.prefix & len_mask(range.len)) - family_step(range.family);
      3: address = route_end(range.family, range.prefix, range.len) + family_step(range.family);
      default: ;
    endcase
    return gen.make_req(
        lane, range.vrf, range.family, address & len_mask(family_bits(range.family))
    );
  endfunction

  always @(negedge clk) begin
    if (walk_traffic_on && rst_n) begin
      for (int l = 0; l < LANES; l++) begin
        while (lane_q[l].size() < traffic_depth) lane_q[l].push_back(hot_req(l));
      end
    end
  end

  // GRANT BOUND
  // The specification bounds the wait of a partition with a queued command
  // by ceil(C / w) rounds, a round lasting at most the sum over the other
  // partitions of their weight plus C frames. C is the longest step in
  // frames. A walk chunk stops at the first node boundary after B frames,
  // and a command's first step holds its structural part before the walk
  // starts, so C is taken as the larger of B and the structural part, plus
  // the node in hand and the waves in flight.
  localparam int unsigned STRUCT_FRAMES = 12;  // structural part of an insert or delete
  localparam int unsigned NODE_FRAMES = 10;  // node in hand: probe, edit, write, drain
  localparam int unsigned HOST_CYCLES = 300;  // doorbell, fetch and completion write
  localparam int unsigned SCRUB_PERIOD_RESET = 16;

  function automatic int unsigned step_frames(int unsigned chunk);
    int unsigned b = (chunk == 0) ? 1 : chunk;
    return ((b > STRUCT_FRAMES) ? b : STRUCT_FRAMES) + NODE_FRAMES;
  endfunction

  // Longest doorbell-to-completion time of one single-step command of
  // partition p, waiting behind the other active partitions.
  function automatic int unsigned grant_limit(int unsigned p, int unsigned chunk,
                                              int unsigned weight[PARTS], bit active[PARTS]);
    int unsigned c = step_frames(chunk);
    int unsigned w = (weight[p] == 0) ? 1 : weight[p];
    int unsigned rounds = (c + w - 1) / w;
    int unsigned round = 0;
    int unsigned frames;
    for (int q = 0; q < PARTS; q++) if (q != p && active[q]) round += weight[q] + c;
    frames = rounds * round;
    frames += frames / SCRUB_PERIOD_RESET + 1;
    return FRAME * (frames + c) + HOST_CYCLES;
  endfunction

  // PREDECESSOR
  // Greatest entry of the subtree below the key, other than the one left
  // out, or 0 with none found.
  function automatic bit greatest_below(logic family, int unsigned stage, int unsigned ptr,
                                        order_key_t key, order_key_t left_out,
                                        ref order_key_t best);
    hem_node_t node = mirror_node(0, family, stage, ptr);
    bit found = 1'b0;
    if ($isunknown(node.count)) return 1'b0;
    for (int unsigned i = 0; i < int'(node.count) && i < MAX_ENTRIES; i++) begin
      order_key_t here = {node.entries[i].addr, node.entries[i].code};
      if (here < key && here != left_out && (!found || here > best)) begin
        best  = here;
        found = 1'b1;
      end
    end
    if (stage < LAST_STAGE && node.count != 0) begin
      for (int unsigned i = 0; i <= int'(node.count) && i < MAX_CHILDREN; i++) begin
        order_key_t below;
        if (greatest_below(
                family, stage + 1, int'(node.children[i]), key, left_out, below
            ) && (!found || below > best)) begin
          best  = below;
          found = 1'b1;
        end
      end
    end
    return found;
  endfunction
