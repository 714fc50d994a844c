// Reference route lists, linear longest match and expected tree entries.
// The models compare packed fields with int counters and indices, so zero
// extension and sign changes are intended, and records are passed whole
// where only some fields are read.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off UNUSEDSIGNAL */
// verilog_format: off
`pragma diagnostic ignore="-Wwidth-expand"
`pragma diagnostic ignore="-Wsign-conversion"
// verilog_format: on
package tb_tree_engine_ref_pkg;
  import hem_pkg::*;

`ifdef TB_CFG_PROOF
  localparam hem_cfg_t CFG = HEM_CFG_PROOF;
`else
  localparam hem_cfg_t CFG = HEM_CFG_REDUCED;
`endif

  localparam int unsigned LEAF_STAGE = CFG.stages - 1;
  localparam int unsigned HOST_W4 = 32;
  localparam int unsigned HOST_W6 = 128;

  // ROUTES AND ANSWERS
  typedef struct packed {
    logic             family;
    logic [VRF_W-1:0] vrf;
    logic [KEY_W-1:0] prefix;    // masked, request alignment
    logic [LEN_W-1:0] len;
    logic [NH_W-1:0]  next_hop;
  } route_t;

  typedef struct packed {
    hem_rsp_status_e  status;
    logic [LEN_W-1:0] len;
    logic [NH_W-1:0]  next_hop;
  } answer_t;

  typedef enum int {
    KIND_BAD,
    KIND_DEFAULT,
    KIND_OVF,
    KIND_TREE
  } kind_e;

  // KEY GEOMETRY
  function automatic int unsigned tree_width(logic family);
    return key_width(CFG, family);
  endfunction

  function automatic int unsigned host_width(logic family);
    return family == FAM_V6 ? HOST_W6 : HOST_W4;
  endfunction

  function automatic logic [ADDR_W-1:0] addr_ones(logic family);
    return {ADDR_W{1'b1}} >> (ADDR_W - tree_width(family));
  endfunction

  function automatic logic [ADDR_W-1:0] tree_addr(logic family, logic [KEY_W-1:0] key);
    if (family == FAM_V6) return ADDR_W'(key >> (KEY_W - tree_width(family)));
    return ADDR_W'(key) & addr_ones(family);
  endfunction

  function automatic logic [KEY_W-1:0] addr_key(logic family, logic [ADDR_W-1:0] addr);
    if (family == FAM_V6) return KEY_W'(addr) << (KEY_W - tree_width(family));
    return KEY_W'(addr);
  endfunction

  function automatic logic [KEY_W-1:0] prefix_mask(logic family, int unsigned len);
    logic [KEY_W-1:0] ones;
    logic [KEY_W-1:0] field;
    ones = '1;
    if (len == 0) return '0;
    if (family == FAM_V6) return ~(ones >> len);
    field = KEY_W'(addr_ones(family));
    return field & ~(field >> len);
  endfunction

  function automatic kind_e route_kind(logic family, int unsigned len);
    if (len == 0) return KIND_DEFAULT;
    if (family == FAM_V6 && len > tree_width(FAM_V6)) return KIND_OVF;
    return KIND_TREE;
  endfunction

  function automatic logic [ADDR_W-1:0] route_start(route_t route);
    return tree_addr(route.family, route.prefix);
  endfunction

  function automatic logic [ADDR_W-1:0] route_end(route_t route);
    return route_start(route) | (addr_ones(route.family) >> route.len);
  endfunction

  function automatic bit route_contains(route_t route, logic [KEY_W-1:0] key);
    logic [ADDR_W-1:0] addr;
    case (route_kind(
        route.family, route.len
    ))
      KIND_DEFAULT: return 1'b1;
      KIND_OVF: return (key & prefix_mask(route.family, route.len)) == route.prefix;
      default: begin
        addr = tree_addr(route.family, key);
        return addr >= route_start(route) && addr <= route_end(route);
      end
    endcase
  endfunction

  function automatic string route_text(route_t route);
    if (route_kind(route.family, route.len) == KIND_TREE) begin
      return $sformatf(
          "%s vrf %0d %h/%0d nh %0h",
          route.family ? "v6" : "v4",
          route.vrf,
          route_start(
              route
          ),
          route.len,
          route.next_hop
      );
    end
    return $sformatf(
        "%s vrf %0d %h/%0d nh %0h",
        route.family ? "v6" : "v4",
        route.vrf,
        route.prefix,
        route.len,
        route.next_hop
    );
  endfunction

  function automatic string answer_text(answer_t answer);
    return $sformatf("%s len %0d nh %0h", answer.status.name(), answer.len, answer.next_hop);
  endfunction

  // ROUTE LISTS
  function automatic int find_route(ref route_t routes[$], input logic family,
                                    input int unsigned vrf, input logic [KEY_W-1:0] prefix,
                                    input int unsigned len);
    foreach (routes[i]) begin
      if (routes[i].family == family && routes[i].vrf == vrf && routes[i].len == len &&
          routes[i].prefix == prefix) begin
        return i;
      end
    end
    return -1;
  endfunction

  function automatic void table_routes(ref route_t routes[$], input logic family,
                                       input int unsigned vrf, ref route_t selected[$]);
    selected.delete();
    foreach (routes[i]) begin
      if (routes[i].family == family && routes[i].vrf == vrf) selected.push_back(routes[i]);
    end
  endfunction

  // Linear longest match over one table, overflow routes included.
  function automatic answer_t ref_lookup(ref route_t routes[$], input logic family,
                                         input int unsigned vrf, input logic [KEY_W-1:0] key);
    answer_t answer;
    int best;
    best   = -1;
    answer = '{status: RSP_MISS, len: '0, next_hop: '0};
    foreach (routes[i]) begin
      if (routes[i].family == family && routes[i].vrf == vrf && route_contains(
              routes[i], key
          )) begin
        if (best < 0 || routes[i].len > routes[best].len) best = i;
      end
    end
    if (best >= 0) begin
      answer.status = routes[best].len == 0 ? RSP_DEFAULT : RSP_HIT;
      answer.len = routes[best].len;
      answer.next_hop = routes[best].next_hop;
    end
    return answer;
  endfunction

  // EXPECTED TREE ENTRIES
  function automatic bit entry_before(hem_entry_t left, hem_entry_t right);
    return {left.addr, left.code} < {right.addr, right.code};
  endfunction

  typedef logic [ADDR_W+CODE_W-1:0] entry_key_t;

  // Sorted entries that the tree of one table must hold, in order. Routes are
  // nested or disjoint, so one sweep with a stack of the routes containing the
  // current address gives every value and covering route.
  function automatic void ref_entries(ref route_t routes[$], input logic family,
                                      input int unsigned vrf, ref hem_entry_t entries[$]);
    route_t by_start[entry_key_t];
    route_t sorted[$];
    route_t stack[$];
    hem_entry_t by_key[entry_key_t];
    hem_entry_t entry;
    logic [ADDR_W-1:0] boundary;
    entry_key_t key;
    int next;
    entries.delete();

    // starts and shared boundaries
    foreach (routes[i]) begin
      if (routes[i].family != family || routes[i].vrf != vrf ||
          route_kind(family, routes[i].len) != KIND_TREE) begin
        continue;
      end
      key = {route_start(routes[i]), CODE_W'(routes[i].len)};
      by_start[key] = routes[i];
      entry = '0;
      entry.addr = route_start(routes[i]);
      entry.code = CODE_W'(routes[i].len);
      by_key[key] = entry;
      if (route_end(routes[i]) != addr_ones(family)) begin
        boundary = route_end(routes[i]) + 1'b1;
        key = {boundary, CODE_W'(0)};
        if (!by_key.exists(key)) begin
          entry = '0;
          entry.addr = boundary;
          by_key[key] = entry;
        end
        by_key[key].aux = hem_value_t'(by_key[key].aux + 1'b1);
      end
    end
    foreach (by_start[k]) sorted.push_back(by_start[k]);

    // sweep in address order
    next = 0;
    foreach (by_key[k]) begin
      entry = by_key[k];
      while (next < sorted.size() && route_start(sorted[next]) <= entry.addr) begin
        while (stack.size() > 0 && route_end(stack[$]) < route_start(sorted[next]))
          void'(stack.pop_back());
        stack.push_back(sorted[next]);
        next++;
      end
      while (stack.size() > 0 && route_end(stack[$]) < entry.addr) void'(stack.pop_back());
      if (stack.size() > 0) begin
        entry.value.len = CODE_W'(stack[$].len);
        entry.value.next_hop = stack[$].next_hop;
      end
      if (entry.code != 0) begin
        entry.aux = '0;
        for (int i = stack.size() - 1; i >= 0; i--) begin
          if (stack[i].len < entry.code) begin
            entry.aux.len = CODE_W'(stack[i].len);
            entry.aux.next_hop = stack[i].next_hop;
            break;
          end
        end
      end
      entries.push_back(entry);
    end
  endfunction

  // A value of length 0 carries no next hop worth comparing.
  function automatic bit value_same(hem_value_t left, hem_value_t right);
    return left.len == right.len && (left.len == 0 || left.next_hop == right.next_hop);
  endfunction

  function automatic bit entry_same(hem_entry_t seen, hem_entry_t expected);
    if (seen.addr != expected.addr || seen.code != expected.code) return 1'b0;
    if (!value_same(seen.value, expected.value)) return 1'b0;
    if (expected.code == 0) return seen.aux == expected.aux;
    return value_same(seen.aux, expected.aux);
  endfunction

  function automatic string entry_text(hem_entry_t entry);
    if (entry.code == 0) begin
      return $sformatf(
          "{%h,0 val %0d/%0h ends %0d}",
          entry.addr,
          entry.value.len,
          entry.value.next_hop,
          entry.aux
      );
    end
    return $sformatf(
        "{%h,%0d val %0d/%0h under %0d/%0h}",
        entry.addr,
        entry.code,
        entry.value.len,
        entry.value.next_hop,
        entry.aux.len,
        entry.aux.next_hop
    );
  endfunction

endpackage
