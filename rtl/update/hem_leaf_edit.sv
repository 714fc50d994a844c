// Pipelined in-place edit of one leaf word for a route insert, replace or delete.
module hem_leaf_edit
  import hem_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear_i,
    input logic start_i,  // leaf word on the tap now
    input hem_node_t held_node_i,  // leaf word, held from the cycle after start_i
    input logic remove_i,
    input logic inner_i,  // delete of an entry held above the leaf
    input logic bound_above_i,  // boundary held above the leaf
    input logic plain_i,  // {s, 0} is a boundary of its own
    input logic walked_i,  // values already given by the walk, only the entry goes
    input hem_value_t inner_under_i,  // that entry's covering route
    input logic [ADDR_W-1:0] start_addr_i,
    input logic [ADDR_W-1:0] bound_addr_i,
    input logic bound_valid_i,
    input logic [CODE_W-1:0] len_i,
    input logic [NH_W-1:0] next_hop_i,
    output logic done_o,
    output logic counted_o,  // found flags and new count valid, a cycle ahead of done
    output logic found_o,
    output logic bound_found_o,
    output logic longer_found_o,
    output hem_value_t longer_value_o,
    output hem_value_t longer_under_o,
    output hem_value_t own_under_o,  // covering route of {s, L}
    output logic bound_addr_found_o,
    output hem_value_t bound_value_o,
    output logic [COUNT_W:0] new_count_o,
    output hem_entry_t [MAX_ENTRIES+1:0] entries_o,  // two beyond a full node before a split
    output logic [MAX_ENTRIES+1:0] start_slot_o,
    output logic [MAX_ENTRIES+1:0] bound_slot_o
);

  localparam int unsigned N = MAX_ENTRIES;
  localparam int unsigned OUT = MAX_ENTRIES + 2;
  localparam int unsigned POS_W = COUNT_W + 1;

  typedef logic [POS_W-1:0] pos_t;

  // PIPELINE VALIDS
  logic compare_valid_q;
  logic select_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      compare_valid_q <= 1'b0;
      select_valid_q  <= 1'b0;
      done_o          <= 1'b0;
    end else if (clear_i || start_i) begin
      compare_valid_q <= start_i;
      select_valid_q  <= 1'b0;
      done_o          <= 1'b0;
    end else begin
      compare_valid_q <= 1'b0;
      select_valid_q  <= compare_valid_q;
      if (select_valid_q) begin
        done_o <= 1'b1;
      end
    end
  end

  // Leaves carry no children.
  logic unused_children;
  assign unused_children = ^held_node_i.children;

  // STAGE 1: PER-ENTRY COMPARES, POSITIONS AND WALK
  // The compares read the leaf word from its path buffer, a cycle after the
  // tap, so that no compare hangs on the tap inputs. They share that cycle
  // with the positions and the walk.
  logic [N-1:0] before_start;  // {addr, code} below {s, L}
  logic [N-1:0] start_match;  // the entry {s, L}
  logic [N-1:0] longer_at_start;  // {s, l} with l above L
  logic [N-1:0] before_bound;  // address below e+1
  logic [N-1:0] at_bound;  // address equal to e+1
  logic [N-1:0] bound_match;  // the entry {e+1, 0}
  logic [N-1:0] value_hit;  // walk rewrites the value
  logic [N-1:0] under_hit;  // walk rewrites the covering route

  always_comb begin
    for (int unsigned i = 0; i < N; i++) begin
      logic       used;
      logic       addr_below_start;
      logic       addr_at_start;
      logic       addr_below_bound;
      logic       addr_at_bound;
      logic       in_range;
      hem_entry_t entry;

      entry = held_node_i.entries[i];
      used = COUNT_W'(i) < held_node_i.count;
      addr_below_start = entry.addr < start_addr_i;
      addr_at_start = entry.addr == start_addr_i;
      addr_below_bound = entry.addr < bound_addr_i;
      addr_at_bound = entry.addr == bound_addr_i;
      in_range = used && !addr_below_start && (!bound_valid_i || addr_below_bound);

      before_start[i] = used && (addr_below_start || (addr_at_start && entry.code < len_i));
      start_match[i] = used && addr_at_start && entry.code == len_i;
      longer_at_start[i] = used && addr_at_start && entry.code > len_i;
      before_bound[i] = used && bound_valid_i && addr_below_bound;
      at_bound[i] = used && bound_valid_i && addr_at_bound;
      bound_match[i] = used && bound_valid_i && addr_at_bound && entry.code == '0;

      // An insert takes over every interval held by a route of length L or
      // shorter, and a delete hands the intervals of its own length back.
      if (plain_i || walked_i) begin
        value_hit[i] = 1'b0;
        under_hit[i] = 1'b0;
      end else if (remove_i) begin
        value_hit[i] = in_range && entry.value.len == len_i;
        under_hit[i] = in_range && entry.code != '0 && entry.aux.len == len_i;
      end else begin
        value_hit[i] = in_range && entry.value.len <= len_i;
        under_hit[i] = in_range && entry.code > len_i && entry.aux.len <= len_i;
      end
    end
  end

  function automatic logic [N-1:0] first_one(logic [N-1:0] bits);
    return bits & ~(bits - 1'b1);
  endfunction

  function automatic pos_t ones(logic [N-1:0] bits);
    pos_t sum;
    sum = '0;
    for (int unsigned i = 0; i < N; i++) begin
      sum = sum + pos_t'(bits[i]);
    end
    return sum;
  endfunction

  logic       [N-1:0] longer_pick;
  logic       [N-1:0] bound_pick;
  hem_value_t         own_under;
  hem_value_t         longer_value;
  hem_value_t         longer_under;
  hem_value_t         bound_value;
  hem_value_t         bound_count;
  hem_value_t         bound_count_next;
  hem_value_t         walk_value;
  logic               found;
  logic               bound_found;

  assign longer_pick = first_one(longer_at_start);
  assign bound_pick  = first_one(at_bound);
  assign found       = |start_match;
  assign bound_found = |bound_match;

  always_comb begin
    own_under    = '0;
    longer_value = '0;
    longer_under = '0;
    bound_value  = '0;
    bound_count  = '0;
    for (int unsigned i = 0; i < N; i++) begin
      own_under |= start_match[i] ? held_node_i.entries[i].aux : '0;
      longer_value |= longer_pick[i] ? held_node_i.entries[i].value : '0;
      longer_under |= longer_pick[i] ? held_node_i.entries[i].aux : '0;
      bound_value |= bound_pick[i] ? held_node_i.entries[i].value : '0;
      bound_count |= bound_match[i] ? held_node_i.entries[i].aux : '0;
    end
  end

  assign walk_value = remove_i ? (inner_i ? inner_under_i : own_under) : hem_value_t'{
          len: len_i,
          next_hop: next_hop_i
      };
  assign bound_count_next = remove_i ? bound_count - 1'b1 : bound_count + 1'b1;

  hem_entry_t [N-1:0] walked_q;
  logic               found_q;
  logic               bound_found_q;
  logic               bound_add_q;
  logic               bound_remove_q;
  logic               count_down_q;  // a shared boundary of its own only counts down
  pos_t               start_pos_q;
  pos_t               bound_pos_q;
  pos_t               count_q;

  always_ff @(posedge clk) begin
    if (compare_valid_q) begin
      for (int unsigned i = 0; i < N; i++) begin
        walked_q[i] <= held_node_i.entries[i];
        if (value_hit[i]) begin
          walked_q[i].value <= walk_value;
        end
        if (under_hit[i]) begin
          walked_q[i].aux <= walk_value;
        end
        // The boundary count moves only for a new route or a removed one.
        if (bound_match[i] && (remove_i || !found)) begin
          walked_q[i].aux <= bound_count_next;
        end
        if (start_match[i] && plain_i) begin
          walked_q[i].aux <= remove_i ? held_node_i.entries[i].aux - 1'b1 :
              held_node_i.entries[i].aux + 1'b1;
        end
      end
      found_q <= found;
      bound_found_q <= bound_found;
      bound_add_q <= !remove_i && !found && bound_valid_i && !bound_found && !bound_above_i;
      bound_remove_q <= remove_i && (found || inner_i) && bound_found && bound_count == VALUE_W'(1);
      count_down_q <= plain_i && remove_i && own_under != VALUE_W'(1);
      start_pos_q <= ones(before_start);
      bound_pos_q <= ones(before_bound);
      count_q <= pos_t'(held_node_i.count);
      longer_found_o <= |longer_at_start;
      longer_value_o <= longer_value;
      longer_under_o <= longer_under;
      own_under_o <= own_under;
      bound_addr_found_o <= |at_bound;
      bound_value_o <= bound_value;
    end
  end

  // STAGE 2: SHIFT
  // Source offsets: out[j] takes walked[j + offset - 2].
  localparam int unsigned NUM_OFFSETS = 5;

  logic insert_mode;
  logic remove_mode;
  logic trim_mode;  // only the boundary can leave this leaf
  pos_t count_next;
  logic found_done_q;
  logic bound_found_done_q;
  pos_t count_done_q;

  assign insert_mode = !remove_i && !found_q;
  assign remove_mode = remove_i && found_q && !count_down_q;
  assign trim_mode   = remove_i && !found_q && inner_i;

  always_comb begin
    count_next = count_q;
    if (insert_mode) begin
      count_next = count_q + 1'b1 + pos_t'(bound_add_q);
    end else if (remove_mode) begin
      count_next = count_q - 1'b1 - pos_t'(bound_remove_q);
    end else if (trim_mode) begin
      count_next = count_q - pos_t'(bound_remove_q);
    end
  end

  always_ff @(posedge clk) begin
    if (select_valid_q) begin
      for (int unsigned j = 0; j < OUT; j++) begin
        logic       [NUM_OFFSETS-1:0] offset_pick;
        logic                         start_slot;
        logic                         bound_slot;
        hem_entry_t                   entry;
        pos_t                         slot;

        slot = pos_t'(j);
        offset_pick = '0;
        start_slot = 1'b0;
        bound_slot = 1'b0;
        if (insert_mode) begin
          if (slot < start_pos_q) begin
            offset_pick[2] = 1'b1;
          end else if (slot == start_pos_q) begin
            start_slot = 1'b1;
          end else if (!bound_add_q) begin
            offset_pick[1] = 1'b1;
          end else if (slot <= bound_pos_q) begin
            offset_pick[1] = 1'b1;
          end else if (slot == bound_pos_q + 1'b1) begin
            bound_slot = 1'b1;
          end else begin
            offset_pick[0] = 1'b1;
          end
        end else if (remove_mode) begin
          if (slot < start_pos_q) begin
            offset_pick[2] = 1'b1;
          end else if (!bound_remove_q || slot + 1'b1 < bound_pos_q) begin
            offset_pick[3] = 1'b1;
          end else begin
            offset_pick[4] = 1'b1;
          end
        end else if (trim_mode && bound_remove_q && slot >= bound_pos_q) begin
          offset_pick[3] = 1'b1;
        end else begin
          offset_pick[2] = 1'b1;
        end

        entry = '0;
        for (int k = 0; k < NUM_OFFSETS; k++) begin
          int source;
          source = int'(j) + k - 2;
          if (source >= 0 && source < int'(N) && offset_pick[k]) begin
            entry |= walked_q[source];
          end
        end
        if (slot >= count_next) begin
          entry = '0;
        end

        entries_o[j]    <= entry;
        start_slot_o[j] <= start_slot;
        bound_slot_o[j] <= bound_slot;
      end
      found_done_q  <= found_q;
      bound_found_done_q <= bound_found_q;
      count_done_q  <= count_next;
    end
  end

  // The count and the found flag are known in the shift cycle, so the plans
  // of the engine can start a cycle before the entries are done.
  assign counted_o   = select_valid_q || done_o;
  assign found_o     = select_valid_q ? found_q : found_done_q;
  assign bound_found_o = select_valid_q ? bound_found_q : bound_found_done_q;
  assign new_count_o = select_valid_q ? count_next : count_done_q;

  // ASSERTIONS
  // Lint reads the reset in disable iff as a synchronous use of rst_n.
  // verilator lint_off SYNCASYNCNET
`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n)
      select_valid_q |-> 32'(count_next) <= MAX_ENTRIES + 2)
  else $error("hem_leaf_edit: new count %0d above %0d", count_next, MAX_ENTRIES + 2);

  assert property (@(posedge clk) disable iff (!rst_n) compare_valid_q |-> $onehot0(
      start_match
  ) && $onehot0(
      bound_match
  ))
  else $error("hem_leaf_edit: duplicate {addr, code} in the leaf");

  assert property (@(posedge clk) disable iff (!rst_n)
      select_valid_q && remove_mode && bound_remove_q |-> bound_pos_q > start_pos_q)
  else $error("hem_leaf_edit: boundary not after the start entry");
`endif

endmodule
