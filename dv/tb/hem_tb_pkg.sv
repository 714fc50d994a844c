// Stimulus generation for the top-level testbench: commands, lookup keys and random routes.
// Testbench code: counters are int and widen narrower fields on purpose, and
// helpers take whole int arguments of which they use the low bits.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off UNUSEDSIGNAL */
// The package holds the generator class.
/* verilator lint_off DECLFILENAME */
package hem_tb_pkg;
  import hem_pkg::*;
  import hem_ref_pkg::*;

  class hem_tb_gen;
    hem_ref_model model;
    int unsigned num_vrfs;
    longint unsigned cookie_seq;
    logic [TAG_W-1:0] next_tag[2];
    int unsigned traffic_vrfs[$];

    function new(hem_ref_model ref_model, int unsigned vrfs);
      model = ref_model;
      num_vrfs = vrfs;
      cookie_seq = 0;
      next_tag[0] = 16'h0100;
      next_tag[1] = 16'h8100;
    endfunction

    // COMMANDS
    function automatic hem_cmd_t make_cmd(hem_opcode_e opcode, logic family, int unsigned vrf,
                                          logic [KEY_W-1:0] prefix, int unsigned len,
                                          logic [NH_W-1:0] next_hop);
      hem_cmd_t cmd = '0;
      cmd.opcode = opcode;
      cmd.family = family;
      cmd.vrf = VRF_W'(vrf);
      cmd.prefix = prefix;
      cmd.len = LEN_W'(len);
      cmd.next_hop = next_hop;
      cookie_seq++;
      cmd.cookie = {$urandom, 32'(cookie_seq)};
      return cmd;
    endfunction

    // LOOKUPS
    function automatic hem_req_t make_req(int unsigned lane, int unsigned vrf, logic family,
                                          addr_t address);
      hem_req_t r;
      r.tag = next_tag[lane];
      next_tag[lane] = next_tag[lane] + 1'b1;
      r.vrf = VRF_W'(vrf);
      r.family = family;
      r.key = to_key(family, address, {$urandom, $urandom, $urandom});
      return r;
    endfunction

    function automatic addr_t random_address(logic family);
      return {$urandom, $urandom, $urandom, $urandom} & len_mask(family_bits(family));
    endfunction

    // Keys on and around the two ends of a route, and one inside it.
    function automatic void route_keys(logic family, addr_t prefix, int unsigned len,
                                       ref addr_t keys[$]);
      addr_t first = prefix & len_mask(len);
      addr_t last = route_end(family, prefix, len);
      addr_t step = family_step(family);
      addr_t middle = first | ({$urandom, $urandom, $urandom, $urandom} & ~len_mask(len));
      keys.push_back(first);
      keys.push_back(last);
      keys.push_back(first - step);
      keys.push_back(last + step);
      keys.push_back(middle & len_mask(family_bits(family)));
    endfunction

    // A lookup on the traffic VRFs: a key on or inside one of their routes,
    // a random key, or now and then a VRF beyond the configured number.
    function automatic hem_req_t random_req(int unsigned lane);
      int unsigned vrf;
      logic family = 1'($urandom_range(1));
      addr_t keys[$];
      if (traffic_vrfs.size() == 0 || $urandom_range(31) == 0) begin
        vrf = (traffic_vrfs.size() == 0 || $urandom_range(1) == 1) ? $urandom_range(num_vrfs - 1) :
            $urandom_range(4095, num_vrfs);
        return make_req(lane, vrf, family, random_address(family));
      end
      vrf = traffic_vrfs[$urandom_range(traffic_vrfs.size()-1)];
      if ($urandom_range(3) != 0 && model.tables.exists(model.table_id(vrf, family))) begin
        hem_ref_table t = model.tables[model.table_id(vrf, family)];
        if (t.size() != 0) begin
          route_key_t key = t.pick();
          route_keys(family, key[127:0], int'(key[LEN_W+127:128]), keys);
        end
      end
      if (keys.size() == 0) return make_req(lane, vrf, family, random_address(family));
      return make_req(lane, vrf, family, keys[$urandom_range(keys.size()-1)]);
    endfunction

    // Every boundary key of every route of the VRFs in both families, plus
    // random keys, alternating between the lanes.
    function automatic void sweep_requests(int unsigned vrfs[$], int unsigned random_keys,
                                           ref hem_req_t lane0[$], ref hem_req_t lane1[$]);
      int unsigned lane = 0;
      foreach (vrfs[i]) begin
        for (int f = 0; f < 2; f++) begin
          logic family = 1'(f);
          addr_t keys[$];
          if (model.tables.exists(model.table_id(vrfs[i], family))) begin
            hem_ref_table t = model.tables[model.table_id(vrfs[i], family)];
            foreach (t.routes[key]) begin
              route_keys(family, key[127:0], int'(key[LEN_W+127:128]), keys);
            end
          end
          for (int unsigned k = 0; k < random_keys; k++) keys.push_back(random_address(family));
          foreach (keys[k]) begin
            if (lane == 0) lane0.push_back(make_req(lane, vrfs[i], family, keys[k]));
            else lane1.push_back(make_req(lane, vrfs[i], family, keys[k]));
            lane = 1 - lane;
          end
        end
      end
    endfunction

    // RANDOM ROUTES
    // Lengths follow the benchmark histogram.
    function automatic int unsigned random_len(logic family);
      int unsigned roll = $urandom_range(99);
      if (family == FAM_V4) begin
        if (roll < 55) return 24;
        if (roll < 80) return $urandom_range(23, 20);
        if (roll < 95) return $urandom_range(19, 16);
        if (roll < 99) return $urandom_range(15, 8);
        return $urandom_range(32, 25);
      end
      if (roll < 40) return 48;
      if (roll < 65) return $urandom_range(47, 32);
      if (roll < 95) return $urandom_range(64, 49);
      return $urandom_range(31, 16);
    endfunction

    // A new route, or one that shares a start or an end with a route of the
    // table or lies inside it; now and then a default or an overflow route.
    function automatic void random_route(int unsigned vrf, output logic family,
                                         output logic [KEY_W-1:0] prefix, output int unsigned len);
      hem_ref_table t;
      addr_t base;
      family = 1'($urandom_range(1));
      len = random_len(family);
      if ($urandom_range(19) == 0) len = 0;
      else if (family == FAM_V6 && $urandom_range(19) == 0) len = $urandom_range(128, 65);
      base = random_address(family);
      t = model.get_table(vrf, family);
      if (t.size() != 0 && $urandom_range(1) == 1) begin
        route_key_t key = t.pick();
        case ($urandom_range(
            2
        ))
          0: base = key[127:0];
          1: base = route_end(family, key[127:0], int'(key[LEN_W+127:128])) + family_step(family);
          default: base = key[127:0] | (base & ~len_mask(int'(key[LEN_W+127:128])));
        endcase
      end
      prefix = to_key(family, base & len_mask(len), '0);
    endfunction

    // An insert of a random route, or a delete of a route of the table when
    // it is already large or by chance.
    function automatic hem_cmd_t random_cmd(int unsigned vrf);
      logic family;
      logic [KEY_W-1:0] prefix;
      int unsigned len;
      hem_ref_table t;
      random_route(vrf, family, prefix, len);
      t = model.get_table(vrf, family);
      if (t.size() != 0 && ($urandom_range(99) < 30 || t.size() > 5)) begin
        route_key_t key = t.pick();
        len = int'(key[LEN_W+127:128]);
        prefix = to_key(family, key[127:0], '0);
        return make_cmd(OP_DELETE, family, vrf, prefix, len, 20'h0);
      end
      return make_cmd(OP_INSERT, family, vrf, prefix, len, 20'($urandom));
    endfunction
  endclass

endpackage
