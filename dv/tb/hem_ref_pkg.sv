// Transaction-level reference model of the route tables and command rules.
// Testbench code: bookkeeping in clocked blocks is blocking on purpose,
// variables start from their declared values, counters are int and widen
// narrower port fields, and records keep fields that only messages use.
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off UNUSEDSIGNAL */
// The package holds the model and its record classes.
/* verilator lint_off DECLFILENAME */
package hem_ref_pkg;
  import hem_pkg::*;

  // ADDRESSES
  // Both families are held left aligned in 128 bits, so one prefix rule
  // serves IPv4 and IPv6.
  typedef logic [127:0] addr_t;
  typedef logic [LEN_W+127:0] route_key_t;  // {length, masked prefix}

  localparam int unsigned V4_BITS = 32;
  localparam int unsigned V6_BITS = 128;
  localparam int unsigned V6_TREE_BITS = 64;

  typedef struct packed {
    hem_rsp_status_e  status;
    logic [LEN_W-1:0] length;
    logic [NH_W-1:0]  next_hop;
  } answer_t;

  function automatic int unsigned family_bits(logic family);
    return family ? V6_BITS : V4_BITS;
  endfunction

  function automatic addr_t len_mask(int unsigned len);
    if (len == 0) return '0;
    return ~({128{1'b1}} >> len);
  endfunction

  // Request key or command prefix to the left-aligned form.
  function automatic addr_t to_addr(logic family, logic [KEY_W-1:0] key);
    if (family == FAM_V6) return key;
    return {key[31:0], 96'd0};
  endfunction

  // Left-aligned address back to a request key. Bits outside the family's
  // address are filled with the given junk, which the block must ignore.
  function automatic logic [KEY_W-1:0] to_key(logic family, addr_t address, logic [95:0] junk);
    if (family == FAM_V6) return address;
    return {junk, address[127:96]};
  endfunction

  function automatic bit contains(addr_t prefix, int unsigned len, addr_t address);
    addr_t mask = len_mask(len);
    return (prefix & mask) == (address & mask);
  endfunction

  // Last address of a route, left aligned, with the family's unused low bits
  // clear.
  function automatic addr_t route_end(logic family, addr_t prefix, int unsigned len);
    addr_t last = prefix | ~len_mask(len);
    return last & len_mask(family_bits(family));
  endfunction

  function automatic addr_t family_step(logic family);
    return family ? 128'd1 : (128'd1 << 96);
  endfunction

  function automatic bit is_tree_route(logic family, int unsigned len);
    return len >= 1 && len <= (family ? V6_TREE_BITS : V4_BITS);
  endfunction

  function automatic bit is_ovf_route(logic family, int unsigned len);
    return family == FAM_V6 && len > V6_TREE_BITS && len <= V6_BITS;
  endfunction

  function automatic string status_name(int status);
    case (status)
      0: return "success";
      1: return "not found";
      2: return "cap exceeded";
      3: return "no space";
      4: return "tree full";
      5: return "overflow full";
      6: return "bad command";
      7: return "ECC error";
      8: return "partly applied";
      9: return "unsupported";
      default: return $sformatf("code %0d", status);
    endcase
  endfunction

  function automatic string answer_str(answer_t answer);
    return $sformatf("{status %0d, length %0d, next hop 0x%05h}", answer.status, answer.length,
                     answer.next_hop);
  endfunction

  function automatic string cmd_str(hem_cmd_t cmd);
    return $sformatf(
        "op %0d fam %0d vrf %0d %032h/%0d nh 0x%05h cookie 0x%016h",
        cmd.opcode,
        cmd.family,
        cmd.vrf,
        cmd.prefix,
        cmd.len,
        cmd.next_hop,
        cmd.cookie
    );
  endfunction

  // Longest route among a set of matching routes.
  function automatic answer_t best_answer(logic [NH_W-1:0] candidates[route_key_t]);
    answer_t answer;
    int best = -1;
    answer = '{status: RSP_MISS, length: '0, next_hop: '0};
    foreach (candidates[key]) begin
      int len = int'(key[LEN_W+127:128]);
      if (len > best) begin
        best = len;
        answer.length = LEN_W'(len);
        answer.next_hop = candidates[key];
        answer.status = (len == 0) ? RSP_DEFAULT : RSP_HIT;
      end
    end
    if (answer.status == RSP_DEFAULT) answer.length = '0;
    return answer;
  endfunction

  // STATISTICS
  function automatic int percentile(int values[$], int unsigned pct);
    int sorted[$];
    int index;
    if (values.size() == 0) return -1;
    sorted = values;
    sorted.sort();
    index = (sorted.size() * pct + 99) / 100 - 1;
    if (index < 0) index = 0;
    return sorted[index];
  endfunction

  // Samples per bucket of the given width, as "low-high:count" for every
  // bucket that holds any.
  function automatic string histogram(int values[$], int unsigned width);
    int unsigned counts[int];
    string text = "";
    foreach (values[i]) begin
      int bucket = values[i] / int'(width);
      if (counts.exists(bucket)) counts[bucket]++;
      else counts[bucket] = 1;
    end
    foreach (counts[bucket]) begin
      text = {
        text, $sformatf(" %0d-%0d:%0d", bucket * width, bucket * width + width - 1, counts[bucket])
      };
    end
    return text;
  endfunction

  // ROUTE TABLE OF ONE VRF AND FAMILY
  // Routes are found by one probe per length in use, longest first, and the
  // tree entries they make are counted as they change, so a table of 32K
  // routes costs no scan per lookup or per command.
  class hem_ref_table;
    logic family;
    logic [NH_W-1:0] routes[route_key_t];
    int unsigned len_count[129];  // routes per length
    // Lookups probe a copy of the routes held per length. Routes of up to
    // 64 bits are keyed by the top 64 bits of their prefix, because a map
    // probe on a 136-bit key cost most of a lookup's time in Verilator.
    logic [NH_W-1:0] short_routes[V6_TREE_BITS+1][logic [63:0]];
    logic [NH_W-1:0] long_routes[V6_BITS+1][addr_t];
    // Lengths in use among the routes of 16 bits and over that lie in each
    // /16, so that a lookup probes only those.
    logic [V6_BITS:0] block_lens[logic [15:0]];
    int unsigned block_count[logic [23:0]];  // {block, length}
    route_key_t route_list[$];  // for a random pick
    int unsigned route_pos[route_key_t];
    int unsigned tree_routes;
    int unsigned boundary_refs[addr_t];  // tree routes ending just below the address

    function new(logic table_family);
      family = table_family;
    endfunction

    function automatic route_key_t key_of(addr_t prefix, int unsigned len);
      return {LEN_W'(len), prefix & len_mask(len)};
    endfunction

    // Called once for every new route and for every change of next hop.
    function automatic void index_put(route_key_t key, logic [NH_W-1:0] next_hop, bit fresh);
      int unsigned len = int'(key[LEN_W+127:128]);
      logic [23:0] block = {key[127:112], 8'(len)};
      if (len <= V6_TREE_BITS) short_routes[len][key[127:64]] = next_hop;
      else long_routes[len][key[127:0]] = next_hop;
      if (!fresh || len < 16) return;
      if (block_count.exists(block)) block_count[block]++;
      else block_count[block] = 1;
      if (!block_lens.exists(key[127:112])) block_lens[key[127:112]] = '0;
      block_lens[key[127:112]][len] = 1'b1;
    endfunction

    function automatic void index_remove(route_key_t key);
      int unsigned len = int'(key[LEN_W+127:128]);
      logic [23:0] block = {key[127:112], 8'(len)};
      if (len <= V6_TREE_BITS) short_routes[len].delete(key[127:64]);
      else long_routes[len].delete(key[127:0]);
      if (len < 16) return;
      if (--block_count[block] != 0) return;
      block_count.delete(block);
      block_lens[key[127:112]][len] = 1'b0;
      if (block_lens[key[127:112]] == '0) block_lens.delete(key[127:112]);
    endfunction

    function automatic void matching(addr_t address, ref logic [NH_W-1:0] found[route_key_t]);
      logic [63:0] top = address[127:64];
      for (int unsigned len = 0; len <= V6_TREE_BITS; len++) begin
        logic [63:0] masked;
        if (len_count[len] == 0) continue;
        masked = (len == 0) ? '0 : top & ~({64{1'b1}} >> len);
        if (short_routes[len].exists(masked)) begin
          found[{LEN_W'(len), masked, 64'd0}] = short_routes[len][masked];
        end
      end
      for (int unsigned len = V6_TREE_BITS + 1; len <= V6_BITS; len++) begin
        addr_t masked;
        if (len_count[len] == 0) continue;
        masked = address & len_mask(len);
        if (long_routes[len].exists(masked)) found[{LEN_W'(len), masked}] = long_routes[len][masked];
      end
    endfunction

    // Routes that contain the address, from the longest down to the first
    // one that is not named in removable. A shorter route can't be the
    // answer while that one stays.
    function automatic void longest_matching(addr_t address,
                                             ref logic [NH_W-1:0] found[route_key_t],
                                             ref bit removable[route_key_t]);
      logic [63:0] top = address[127:64];
      logic [V6_BITS:0] in_block = block_lens.exists(address[127:112]) ?
          block_lens[address[127:112]] : '0;
      for (int len = V6_BITS; len > V6_TREE_BITS; len--) begin
        addr_t      masked;
        route_key_t key;
        if (!in_block[len]) continue;
        masked = address & len_mask(len);
        if (!long_routes[len].exists(masked)) continue;
        key = {LEN_W'(len), masked};
        found[key] = long_routes[len][masked];
        if (!removable.exists(key)) return;
      end
      for (int len = V6_TREE_BITS; len >= 0; len--) begin
        logic [63:0] masked;
        route_key_t  key;
        if ((len >= 16) ? !in_block[len] : len_count[len] == 0) continue;
        masked = (len == 0) ? '0 : top & ~({64{1'b1}} >> len);
        if (!short_routes[len].exists(masked)) continue;
        key = {LEN_W'(len), masked, 64'd0};
        found[key] = short_routes[len][masked];
        if (!removable.exists(key)) return;
      end
    endfunction

    function automatic int unsigned size();
      return route_list.size();
    endfunction

    function automatic route_key_t pick();
      return route_list[$urandom_range(route_list.size()-1)];
    endfunction

    // Address of the boundary entry of a tree route, or all ones for none.
    function automatic bit boundary_of(route_key_t key, output addr_t boundary);
      int unsigned len = int'(key[LEN_W+127:128]);
      addr_t last = route_end(family, key[127:0], len);
      boundary = last + family_step(family);
      return last != len_mask(family_bits(family));
    endfunction

    function automatic void put(route_key_t key, logic [NH_W-1:0] next_hop);
      int unsigned len = int'(key[LEN_W+127:128]);
      addr_t boundary;
      index_put(key, next_hop, !routes.exists(key));
      if (routes.exists(key)) begin
        routes[key] = next_hop;
        return;
      end
      routes[key] = next_hop;
      len_count[len]++;
      route_pos[key] = route_list.size();
      route_list.push_back(key);
      if (!is_tree_route(family, len)) return;
      tree_routes++;
      if (boundary_of(key, boundary)) begin
        if (boundary_refs.exists(boundary)) boundary_refs[boundary]++;
        else boundary_refs[boundary] = 1;
      end
    endfunction

    function automatic void remove(route_key_t key);
      int unsigned len = int'(key[LEN_W+127:128]);
      int unsigned pos;
      addr_t boundary;
      if (!routes.exists(key)) return;
      routes.delete(key);
      index_remove(key);
      len_count[len]--;
      pos = route_pos[key];
      route_list[pos] = route_list[$];
      route_pos[route_list[pos]] = pos;
      void'(route_list.pop_back());
      route_pos.delete(key);
      if (!is_tree_route(family, len)) return;
      tree_routes--;
      if (boundary_of(key, boundary)) begin
        if (--boundary_refs[boundary] == 0) boundary_refs.delete(boundary);
      end
    endfunction

    // Tree entries: one start entry per tree route and one shared boundary
    // entry per distinct end plus one, none for a route ending at all ones.
    // An extra route may be counted as if it were inserted.
    function automatic int unsigned tree_entries(bit with_extra = 1'b0, route_key_t extra = '0);
      int unsigned count = tree_routes + boundary_refs.num();
      int unsigned len = int'(extra[LEN_W+127:128]);
      addr_t boundary;
      if (!with_extra || routes.exists(extra) || !is_tree_route(family, len)) return count;
      count++;
      if (boundary_of(extra, boundary) && !boundary_refs.exists(boundary)) count++;
      return count;
    endfunction
  endclass

  // HOST MEMORY EVENTS
  typedef enum int {
    EV_READ_ADDR,   // read address accepted
    EV_READ_DONE,   // last read beat delivered
    EV_WRITE,       // write beat stored
    EV_WRITE_ERROR  // write beat answered with an error and not stored
  } mem_event_kind_e;

  typedef struct {
    mem_event_kind_e kind;
    logic [63:0]     addr;
    int unsigned     beats;
    logic [1:0]      resp;
    longint unsigned cycle;
    logic [127:0]    data;
    logic [15:0]     strb;
    int unsigned     id;
    int              error_beat;  // first beat answered with an error, -1 for none
  } mem_event_t;

  // COMMAND AND LOOKUP RECORDS
  class hem_ref_cmd;
    int unsigned index;  // command ring index
    hem_cmd_t cmd;
    longint unsigned doorbell_cycle;
    longint unsigned data_cycle;  // read data delivered
    longint unsigned done_cycle;  // completion stored in host memory
    bit rung;
    bit fetched;
    bit read_ok;
    int status;

    function new(int unsigned ring_index, hem_cmd_t command);
      index = ring_index;
      cmd   = command;
    endfunction
  endclass

  class hem_ref_lookup;
    hem_req_t req;
    longint unsigned accept_cycle;
    answer_t answers[$];

    function new(hem_req_t request, longint unsigned cycle);
      req = request;
      accept_cycle = cycle;
    endfunction

    function automatic bit allows(answer_t answer);
      foreach (answers[i]) if (answers[i] == answer) return 1'b1;
      return 1'b0;
    endfunction

    function automatic string expected_str();
      string text = "";
      foreach (answers[i]) text = {text, (i == 0) ? "" : " or ", answer_str(answers[i])};
      return text;
    endfunction
  endclass

  // MODEL
  class hem_ref_model;
    int unsigned num_vrfs;
    int unsigned ovf_capacity;

    hem_ref_table tables[int];
    int unsigned partition_of[];
    int unsigned ovf_used;
    int unsigned route_count[int];
    bit refusal_allowed = 1'b0;  // tree full or no space taken for a new tree route
    hem_cmd_t refused_cmds[$];
    int refused_status[$];

    function new(hem_cfg_t cfg);
      num_vrfs = cfg.vrfs;
      ovf_capacity = cfg.ovf_entries;
      clear();
    endfunction

    // State after reset and init.
    function automatic void clear();
      tables.delete();
      route_count.delete();
      partition_of = new[num_vrfs];
      foreach (partition_of[v]) partition_of[v] = 0;
      ovf_used = 0;
    endfunction

    function automatic int table_id(int unsigned vrf, logic family);
      return int'(vrf) * 2 + int'(family);
    endfunction

    function automatic hem_ref_table get_table(int unsigned vrf, logic family);
      int id = table_id(vrf, family);
      if (!tables.exists(id)) tables[id] = new(family);
      return tables[id];
    endfunction

    function automatic bit vrf_empty(int unsigned vrf);
      return !route_count.exists(int'(vrf)) || route_count[int'(vrf)] == 0;
    endfunction

    function automatic bit route_exists(int unsigned vrf, logic family, addr_t prefix,
                                        int unsigned len);
      hem_ref_table t;
      if (!tables.exists(table_id(vrf, family))) return 1'b0;
      t = tables[table_id(vrf, family)];
      return t.routes.exists(t.key_of(prefix, len));
    endfunction

    // LOOKUP
    function automatic answer_t lookup(int unsigned vrf, logic family, logic [KEY_W-1:0] key);
      logic [NH_W-1:0] found[route_key_t];
      bit              none[route_key_t];
      if (vrf >= num_vrfs || !tables.exists(table_id(vrf, family))) return '0;
      tables[table_id(vrf, family)].longest_matching(to_addr(family, key), found, none);
      return best_answer(found);
    endfunction

    // Answers a lookup may give while the listed commands of its VRF and
    // family are in progress: the committed table with any subset of them
    // applied in order, because each may still end refused.
    // Past six relevant commands only their prefixes in order are taken.
    function automatic void answer_set(int unsigned vrf, logic family, logic [KEY_W-1:0] key,
                                       hem_cmd_t pending[$], ref answer_t answers[$]);
      logic [NH_W-1:0] base[route_key_t];
      bit removable[route_key_t];  // routes that a pending delete names
      hem_cmd_t relevant[$];
      addr_t address = to_addr(family, key);
      int unsigned combos;

      answers.delete();
      if (vrf >= num_vrfs) begin
        answers.push_back('0);
        return;
      end

      foreach (pending[i]) begin
        if (contains(to_addr(family, pending[i].prefix), int'(pending[i].len), address)) begin
          relevant.push_back(pending[i]);
          if (pending[i].opcode != OP_INSERT) begin
            removable[{
              pending[i].len, to_addr(family, pending[i].prefix) & len_mask(int'(pending[i].len))
            }] = 1'b1;
          end
        end
      end
      if (tables.exists(table_id(vrf, family))) begin
        tables[table_id(vrf, family)].longest_matching(address, base, removable);
      end

      combos = (relevant.size() <= 6) ? (1 << relevant.size()) : relevant.size() + 1;
      for (int unsigned c = 0; c < combos; c++) begin
        logic [NH_W-1:0] trial[route_key_t];
        answer_t answer;
        bit seen = 1'b0;
        trial = base;
        foreach (relevant[i]) begin
          bit chosen = (relevant.size() <= 6) ? c[i] : (i < c);
          route_key_t key_i;
          if (!chosen) continue;
          key_i = {
            relevant[i].len, to_addr(family, relevant[i].prefix) & len_mask(int'(relevant[i].len))
          };
          if (relevant[i].opcode == OP_INSERT) trial[key_i] = relevant[i].next_hop;
          else if (trial.exists(key_i)) trial.delete(key_i);
        end
        answer = best_answer(trial);
        foreach (answers[j]) if (answers[j] == answer) seen = 1'b1;
        if (!seen) answers.push_back(answer);
      end
    endfunction

    // COMMANDS
    // True when a command could change its table if it succeeded.
    function automatic bit may_change(int unsigned partition, hem_cmd_t cmd);
      return predict_bad(partition, cmd) == 0;
    endfunction

    function automatic int predict_bad(int unsigned partition, hem_cmd_t cmd);
      if (cmd.opcode != OP_INSERT && cmd.opcode != OP_DELETE) return ST_BAD_CMD;
      if (cmd.len > family_bits(cmd.family)) return ST_BAD_CMD;
      if (cmd.vrf >= num_vrfs) return ST_BAD_CMD;
      if (partition_of[cmd.vrf] != partition) return ST_BAD_CMD;
      return 0;
    endfunction

    // Status the specification gives for the command against the committed
    // table.
    function automatic int predict(int unsigned partition, hem_cmd_t cmd);
      addr_t prefix = to_addr(cmd.family, cmd.prefix);
      bit present;
      int bad = predict_bad(partition, cmd);
      if (bad != 0) return bad;
      present = route_exists(int'(cmd.vrf), cmd.family, prefix, int'(cmd.len));
      if (cmd.opcode == OP_DELETE) return present ? ST_SUCCESS : ST_NOT_FOUND;
      if (present) return ST_SUCCESS;
      if (is_ovf_route(cmd.family, int'(cmd.len)) && ovf_used >= ovf_capacity) return ST_OVF_FULL;
      return ST_SUCCESS;
    endfunction

    // Checks a completion status and applies the command when it took
    // effect. Returns an empty string when the status is acceptable.
    function automatic string complete(int unsigned partition, hem_cmd_t cmd, int status);
      int expected = predict(partition, cmd);
      hem_ref_table t;
      route_key_t key;
      bit fresh;
      t = get_table(int'(cmd.vrf), cmd.family);
      key = t.key_of(to_addr(cmd.family, cmd.prefix), int'(cmd.len));
      fresh = cmd.opcode == OP_INSERT && !t.routes.exists(key);
      if ((status == ST_NO_SPACE || status == ST_TREE_FULL) && expected == ST_SUCCESS && fresh &&
          is_tree_route(
              cmd.family, int'(cmd.len)
          ) && refusal_allowed) begin
        refused_cmds.push_back(cmd);
        refused_status.push_back(status);
        return "";
      end
      if (status != expected) begin
        return $sformatf(
            "status %0d (%s), expected %0d (%s)",
            status,
            status_name(
                status
            ),
            expected,
            status_name(
                expected
            )
        );
      end
      if (status != ST_SUCCESS) return "";

      if (cmd.opcode == OP_INSERT) begin
        if (fresh) begin
          route_count[int'(cmd.vrf)] = vrf_empty(int'(cmd.vrf)) ? 1 :
              route_count[int'(cmd.vrf)] + 1;
          if (is_ovf_route(cmd.family, int'(cmd.len))) ovf_used++;
        end
        t.put(key, cmd.next_hop);
      end else begin
        t.remove(key);
        route_count[int'(cmd.vrf)]--;
        if (is_ovf_route(cmd.family, int'(cmd.len))) ovf_used--;
      end
      return "";
    endfunction

    // PARTITION MAP
    // The testbench adds the rule on queued and running commands, which it
    // tracks itself.
    function automatic bit map_write(int unsigned vrf, int unsigned partition, bit busy);
      if (vrf >= num_vrfs) return 1'b0;
      if (!vrf_empty(vrf) || busy) return 1'b0;
      partition_of[vrf] = partition;
      return 1'b1;
    endfunction
  endclass

endpackage
