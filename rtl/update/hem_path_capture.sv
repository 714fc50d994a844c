// Capture of one lane's probe path: node word, pointer and child index at every level.
module hem_path_capture
  import hem_pkg::*;
#(
    parameter hem_cfg_t CFG = HEM_CFG_FULL,
    parameter bit RANGE_CHECKS = 1'b1  // check internal nodes against [s, e+1]
) (
    input logic clk,
    input logic rst_n,
    input logic clear_i,  // probe wave accepted
    input logic enable_i,  // probe wave in flight
    input logic [WAVE_ID_W-1:0] wave_i,  // id of the probe wave
    input logic family_i,
    input logic [ADDR_W-1:0] key_i,  // probe key and code of this lane
    input logic [CODE_W-1:0] code_i,
    input logic [ADDR_W-1:0] start_addr_i,
    input logic [ADDR_W-1:0] bound_addr_i,
    input logic bound_valid_i,
    input logic [CODE_W-1:0] len_i,
    input hem_tap_root_t tap_root_i,
    input hem_tap_default_t tap_default_i,
    input hem_tap_node_t [1:0][MAX_STAGES-1:0] tap_node_i,
    input hem_probe_rsp_t probe_rsp_i,
    input logic store_i,  // overwrite one buffered node
    input logic [STAGE_W-1:0] store_stage_i,
    input hem_node_t store_node_i,
    output logic root_seen_o,
    output hem_root_t root_o,
    output logic default_seen_o,
    output hem_default_t default_o,
    output logic leaf_tap_o,  // leaf word on the tap now
    output logic [MAX_STAGES-1:0] seen_o,
    output hem_node_t [MAX_STAGES-1:0] node_o,
    output logic [MAX_STAGES-1:0][PTR_W-1:0] ptr_o,
    output logic [MAX_STAGES-1:0][COUNT_W:0] index_o,  // child taken, entries not above the key
    output logic [MAX_STAGES-1:0] match_o,  // node holds the probe's {key, code}
    output logic busy_o,  // last index still being computed
    output logic inner_touch_o,  // internal entry address in [s, e+1]
    output logic inner_match_o,  // internal entry {s, L}
    output logic inner_other_o,  // inner_touch_o by an entry other than {s, L} and {e+1, 0}
    output logic rsp_seen_o,
    output hem_probe_rsp_t rsp_o,
    output logic longer_o,  // internal {s, l} with l above L
    output hem_value_t longer_value_o,  // value and covering route of the lowest such entry
    output hem_value_t longer_under_o,
    output logic bound_addr_o,  // internal entry at e+1
    output hem_value_t bound_value_o
);

  localparam int unsigned LEAF_STAGE = CFG.stages - 1;

  // TAP SELECT
  // One probe reads one node per stage, three cycles apart, so at most one
  // tap of the lane is valid in a cycle. An uncorrectable word is never
  // taken, so its stage, root or default stays unseen.
  logic          [MAX_STAGES-1:0] tap_hit;
  logic                           any_tap;
  logic          [   STAGE_W-1:0] tap_stage;
  hem_tap_node_t                  tap_word;

  always_comb begin
    tap_hit   = '0;
    any_tap   = 1'b0;
    tap_stage = '0;
    tap_word  = '0;
    for (int unsigned stage = 0; stage < CFG.stages; stage++) begin
      tap_hit[stage] = enable_i && tap_node_i[family_i][stage].valid &&
          tap_node_i[family_i][stage].wave == wave_i &&
          tap_node_i[family_i][stage].ecc != ECC_UNCORRECTABLE;
      if (tap_hit[stage]) begin
        any_tap   = 1'b1;
        tap_stage = STAGE_W'(stage);
        tap_word |= tap_node_i[family_i][stage];
      end
    end
  end

  assign leaf_tap_o      = tap_hit[LEAF_STAGE];

  logic root_hit;
  logic default_hit;
  logic rsp_hit;

  assign root_hit = enable_i && tap_root_i.valid && tap_root_i.wave == wave_i &&
      tap_root_i.ecc != ECC_UNCORRECTABLE;
  assign default_hit = enable_i && tap_default_i.valid && tap_default_i.wave == wave_i &&
      tap_default_i.ecc != ECC_UNCORRECTABLE;
  assign rsp_hit = enable_i && probe_rsp_i.valid && probe_rsp_i.wave == wave_i;

  // ROOT, DEFAULT AND RESPONSE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      root_seen_o    <= 1'b0;
      default_seen_o <= 1'b0;
      rsp_seen_o     <= 1'b0;
      seen_o         <= '0;
    end else if (clear_i) begin
      root_seen_o    <= 1'b0;
      default_seen_o <= 1'b0;
      rsp_seen_o     <= 1'b0;
      seen_o         <= '0;
    end else begin
      if (root_hit) begin
        root_seen_o <= 1'b1;
      end
      if (default_hit) begin
        default_seen_o <= 1'b1;
      end
      if (rsp_hit) begin
        rsp_seen_o <= 1'b1;
      end
      seen_o <= seen_o | tap_hit;
    end
  end

  always_ff @(posedge clk) begin
    if (root_hit) begin
      root_o <= tap_root_i.root;
    end
    if (default_hit) begin
      default_o <= tap_default_i.dflt;
    end
    if (rsp_hit) begin
      rsp_o <= probe_rsp_i;
    end
  end

  // PATH BUFFER
  // The engine reuses the buffer for the nodes it builds once the path has
  // been judged. Each level takes its own stage's tap, so the select of
  // the rank copy stays off the buffer's inputs.
  always_ff @(posedge clk) begin
    for (int unsigned stage = 0; stage < MAX_STAGES; stage++) begin
      if (tap_hit[stage]) begin
        node_o[stage] <= tap_node_i[family_i][stage].node;
        ptr_o[stage]  <= tap_node_i[family_i][stage].ptr;
      end else if (store_i && store_stage_i == STAGE_W'(stage)) begin
        node_o[stage] <= store_node_i;
      end
    end
  end

  // CHILD INDEX
  // The rank is taken one cycle after the tap from a copy of the word, so the
  // compare has a cycle of its own, as in a level stage.
  logic                         rank_valid_q;
  logic       [    STAGE_W-1:0] rank_stage_q;
  logic       [    COUNT_W-1:0] rank_count_q;
  hem_entry_t [MAX_ENTRIES-1:0] rank_entries_q;
  logic       [MAX_ENTRIES-1:0] not_above;
  logic       [MAX_ENTRIES-1:0] equal;
  logic       [MAX_ENTRIES-1:0] used;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rank_valid_q <= 1'b0;
    end else begin
      rank_valid_q <= any_tap && !clear_i;
    end
  end

  always_ff @(posedge clk) begin
    if (any_tap) begin
      rank_stage_q   <= tap_stage;
      rank_count_q   <= tap_word.node.count;
      rank_entries_q <= tap_word.node.entries;
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < MAX_ENTRIES; i++) begin
      used[i] = COUNT_W'(i) < rank_count_q;
      not_above[i] = used[i] && {rank_entries_q[i].addr, rank_entries_q[i].code} <= {key_i, code_i};
      equal[i] = used[i] && {rank_entries_q[i].addr, rank_entries_q[i].code} == {key_i, code_i};
    end
  end

  function automatic logic [COUNT_W:0] ones(logic [MAX_ENTRIES-1:0] bits);
    logic [COUNT_W:0] sum;
    sum = '0;
    for (int unsigned i = 0; i < MAX_ENTRIES; i++) begin
      sum = sum + (COUNT_W + 1)'(bits[i]);
    end
    return sum;
  endfunction

  always_ff @(posedge clk) begin
    if (rank_valid_q) begin
      for (int unsigned stage = 0; stage < MAX_STAGES; stage++) begin
        if (rank_stage_q == STAGE_W'(stage)) begin
          index_o[stage] <= ones(not_above);
          match_o[stage] <= |equal;
        end
      end
    end
  end

  assign busy_o = rank_valid_q;

  // INTERNAL ENTRIES AT s AND e+1
  // Entries that share the address of a new start entry or boundary carry
  // the value the new entry takes. A deeper node lies left of the entries
  // above it, so its entry at s is the lower one and replaces theirs.
  logic       [MAX_ENTRIES-1:0] longer_hit;
  logic       [MAX_ENTRIES-1:0] longer_pick;
  logic       [MAX_ENTRIES-1:0] at_bound;
  hem_entry_t                   longer_entry;
  hem_value_t                   at_bound_value;
  logic                         inner_rank;

  assign inner_rank = rank_valid_q && 32'(rank_stage_q) != LEAF_STAGE;

  always_comb begin
    for (int unsigned i = 0; i < MAX_ENTRIES; i++) begin
      longer_hit[i] = used[i] && rank_entries_q[i].addr == start_addr_i &&
          rank_entries_q[i].code > len_i;
      at_bound[i] = used[i] && bound_valid_i && rank_entries_q[i].addr == bound_addr_i;
    end
    longer_pick    = longer_hit & ~(longer_hit - 1'b1);
    longer_entry   = '0;
    at_bound_value = '0;
    for (int unsigned i = 0; i < MAX_ENTRIES; i++) begin
      longer_entry |= longer_pick[i] ? rank_entries_q[i] : '0;
      at_bound_value |= at_bound[i] ? rank_entries_q[i].value : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      longer_o     <= 1'b0;
      bound_addr_o <= 1'b0;
    end else if (clear_i) begin
      longer_o     <= 1'b0;
      bound_addr_o <= 1'b0;
    end else if (inner_rank) begin
      longer_o     <= longer_o || |longer_hit;
      bound_addr_o <= bound_addr_o || |at_bound;
    end
  end

  always_ff @(posedge clk) begin
    if (inner_rank && |longer_hit) begin
      longer_value_o <= longer_entry.value;
      longer_under_o <= longer_entry.aux;
    end
    if (inner_rank && |at_bound) begin
      bound_value_o <= at_bound_value;
    end
  end

  // INTERNAL NODE CHECKS
  if (RANGE_CHECKS) begin : g_checks
    logic [MAX_ENTRIES-1:0] touch;
    logic [MAX_ENTRIES-1:0] match;
    logic [MAX_ENTRIES-1:0] bound_match;
    logic                   inner;

    assign inner = 32'(rank_stage_q) != LEAF_STAGE;

    always_comb begin
      for (int unsigned i = 0; i < MAX_ENTRIES; i++) begin
        logic [ADDR_W-1:0] addr;
        addr = rank_entries_q[i].addr;
        touch[i] = used[i] && addr >= start_addr_i && (!bound_valid_i || addr <= bound_addr_i);
        match[i] = used[i] && addr == start_addr_i && rank_entries_q[i].code == len_i;
        bound_match[i] = used[i] && bound_valid_i && addr == bound_addr_i &&
            rank_entries_q[i].code == '0;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        inner_touch_o <= 1'b0;
        inner_match_o <= 1'b0;
        inner_other_o <= 1'b0;
      end else if (clear_i) begin
        inner_touch_o <= 1'b0;
        inner_match_o <= 1'b0;
        inner_other_o <= 1'b0;
      end else if (rank_valid_q && inner) begin
        inner_touch_o <= inner_touch_o || |touch;
        inner_match_o <= inner_match_o || |match;
        inner_other_o <= inner_other_o || |(touch & ~match & ~bound_match);
      end
    end
  end else begin : g_no_checks
    logic unused_checks;

    assign inner_touch_o = 1'b0;
    assign inner_match_o = 1'b0;
    assign inner_other_o = 1'b0;
    assign unused_checks = ^{start_addr_i, bound_addr_i, bound_valid_i, len_i};
  end

  logic unused_tap;
  assign unused_tap = ^{tap_word.valid, tap_word.wave, tap_word.ecc, tap_word.ptr,
                        tap_word.node.children};

  // ASSERTIONS
  // Lint reads the reset in disable iff as a synchronous use of rst_n.
  // verilator lint_off SYNCASYNCNET
`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(tap_hit))
  else $error("hem_path_capture: two node taps of one probe in a cycle");

  assert property (@(posedge clk) disable iff (!rst_n)
      tap_hit[LEAF_STAGE] |-> tap_word.node.count <= COUNT_W'(max_entries(
      CFG, family_i
  )))
  else $error("hem_path_capture: leaf count %0d above the family's maximum", tap_word.node.count);

  assert property (@(posedge clk) disable iff (!rst_n) (tap_hit & seen_o) == '0)
  else $error("hem_path_capture: second tap of one stage in a probe wave");

  assert property (@(posedge clk) disable iff (!rst_n) rank_valid_q |-> $onehot0(equal))
  else $error("hem_path_capture: duplicate {addr, code} in a node");

  assert property (@(posedge clk) disable iff (!rst_n) store_i |-> !enable_i)
  else $error("hem_path_capture: buffer overwritten while the probe is in flight");
`endif
  // verilator lint_on SYNCASYNCNET

endmodule
