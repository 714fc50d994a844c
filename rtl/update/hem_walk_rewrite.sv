// Walk capture of one lane: each path node rewritten as its tap arrives.
module hem_walk_rewrite
  import hem_pkg::*;
#(
    parameter hem_cfg_t CFG = HEM_CFG_FULL
) (
    input logic clk,
    input logic rst_n,
    input logic clear_i,  // probe wave accepted, not a read
    input logic enable_i,  // probe wave in flight
    input logic [WAVE_ID_W-1:0] wave_i,
    input logic family_i,
    input logic [ADDR_W-1:0] key_i,  // probe key and code
    input logic [CODE_W-1:0] code_i,
    input logic [ADDR_W-1:0] from_i,
    input logic [ADDR_W-1:0] to_i,
    input logic below_i,
    input logic [CODE_W-1:0] len_i,
    input hem_value_t value_i,
    input hem_tap_root_t tap_root_i,
    input hem_tap_node_t [1:0][MAX_STAGES-1:0] tap_node_i,
    input hem_probe_rsp_t probe_rsp_i,
    output logic busy_o,  // a tap still in the pipeline
    output logic root_seen_o,
    output logic root_bad_o,
    output hem_root_t root_o,
    output logic rsp_seen_o,
    output hem_probe_rsp_t rsp_o,
    output logic [MAX_STAGES-1:0] seen_o,
    output logic [MAX_STAGES-1:0] bad_o,  // uncorrectable word
    output logic [MAX_STAGES-1:0][PTR_W-1:0] ptr_o,
    output hem_node_t [MAX_STAGES-1:0] node_o,  // rewritten word
    output logic [MAX_STAGES-1:0] change_o,
    output logic [MAX_STAGES-1:0] next_valid_o,  // entry above the key
    output logic [MAX_STAGES-1:0][ADDR_W-1:0] next_addr_o,
    output logic [MAX_STAGES-1:0][CODE_W-1:0] next_code_o,
    output logic [MAX_STAGES-1:0] second_valid_o,  // the entry after it
    output logic [MAX_STAGES-1:0][ADDR_W-1:0] second_addr_o,
    output logic [MAX_STAGES-1:0][CODE_W-1:0] second_code_o,
    output logic [MAX_STAGES-1:0][PTR_W-1:0] child_o  // child the key goes to
);

  // TAP SELECT
  // A probe reads one node per stage, three cycles apart.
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
          tap_node_i[family_i][stage].wave == wave_i;
      if (tap_hit[stage]) begin
        any_tap   = 1'b1;
        tap_stage = STAGE_W'(stage);
        tap_word |= tap_node_i[family_i][stage];
      end
    end
  end

  logic root_hit;
  logic rsp_hit;

  assign root_hit = enable_i && tap_root_i.valid && tap_root_i.wave == wave_i;
  assign rsp_hit  = enable_i && probe_rsp_i.valid && probe_rsp_i.wave == wave_i;

  // ROOT AND RESPONSE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      root_seen_o <= 1'b0;
      rsp_seen_o  <= 1'b0;
    end else if (clear_i) begin
      root_seen_o <= 1'b0;
      rsp_seen_o  <= 1'b0;
    end else begin
      if (root_hit) begin
        root_seen_o <= 1'b1;
      end
      if (rsp_hit) begin
        rsp_seen_o <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (root_hit) begin
      root_o     <= tap_root_i.root;
      root_bad_o <= tap_root_i.ecc == ECC_UNCORRECTABLE;
    end
    if (rsp_hit) begin
      rsp_o <= probe_rsp_i;
    end
  end

  // TAP REGISTER
  logic                    tap_valid_q;
  logic      [STAGE_W-1:0] tap_stage_q;
  logic      [  PTR_W-1:0] tap_ptr_q;
  logic                    tap_bad_q;
  hem_node_t               tap_node_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tap_valid_q <= 1'b0;
    end else begin
      tap_valid_q <= any_tap && !clear_i;
    end
  end

  // The word is taken in every cycle and read only behind tap_valid_q, so
  // that the select, which comes from the taps' own fields, drives no enable.
  always_ff @(posedge clk) begin
    tap_stage_q <= tap_stage;
    tap_ptr_q   <= tap_word.ptr;
    tap_bad_q   <= tap_word.ecc == ECC_UNCORRECTABLE;
    tap_node_q  <= tap_word.node;
  end

  // ENTRY COMPARE
  // Range, length and key compares of every entry run in parallel, and the
  // select that uses them has a cycle of its own.
  logic [MAX_ENTRIES-1:0] used;
  logic [MAX_ENTRIES-1:0] in_range;
  logic [MAX_ENTRIES-1:0] value_hit;
  logic [MAX_ENTRIES-1:0] aux_hit;
  logic [MAX_ENTRIES-1:0] above;
  logic [MAX_ENTRIES-1:0] differs;  // a hit that changes the stored value

  function automatic logic length_hit(logic [CODE_W-1:0] length, logic below,
                                      logic [CODE_W-1:0] target);
    return below ? (length < target) : (length == target);
  endfunction

  always_comb begin
    for (int unsigned i = 0; i < MAX_ENTRIES; i++) begin
      hem_entry_t entry;
      entry = tap_node_q.entries[i];
      used[i] = COUNT_W'(i) < tap_node_q.count;
      in_range[i] = used[i] && entry.addr >= from_i && entry.addr <= to_i;
      value_hit[i] = in_range[i] && length_hit(entry.value.len, below_i, len_i);
      aux_hit[i] = in_range[i] && entry.code > len_i && length_hit(entry.aux.len, below_i, len_i);
      above[i] = used[i] && {entry.addr, entry.code} > {key_i, code_i};
      differs[i] = (value_hit[i] && entry.value != value_i) || (aux_hit[i] && entry.aux != value_i);
    end
  end

  logic                        cmp_valid_q;
  logic      [    STAGE_W-1:0] cmp_stage_q;
  logic      [      PTR_W-1:0] cmp_ptr_q;
  logic                        cmp_bad_q;
  hem_node_t                   cmp_node_q;
  logic      [MAX_ENTRIES-1:0] cmp_value_hit_q;
  logic      [MAX_ENTRIES-1:0] cmp_aux_hit_q;
  logic      [MAX_ENTRIES-1:0] cmp_above_q;
  logic                        cmp_change_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmp_valid_q <= 1'b0;
    end else begin
      cmp_valid_q <= tap_valid_q && !clear_i;
    end
  end

  always_ff @(posedge clk) begin
    if (tap_valid_q) begin
      cmp_stage_q     <= tap_stage_q;
      cmp_ptr_q       <= tap_ptr_q;
      cmp_bad_q       <= tap_bad_q;
      cmp_node_q      <= tap_node_q;
      cmp_value_hit_q <= value_hit;
      cmp_aux_hit_q   <= aux_hit;
      cmp_above_q     <= above;
      cmp_change_q    <= |differs;
    end
  end

  // REWRITE AND NEXT ENTRY
  // Entries ascend, so the first entry above the key is the one whose left
  // neighbour is not above it.
  hem_node_t                   rewritten;
  logic      [MAX_ENTRIES-1:0] first;
  logic      [MAX_ENTRIES-1:0] second;
  logic                        next_valid;
  logic      [     ADDR_W-1:0] next_addr;
  logic      [     CODE_W-1:0] next_code;
  logic                        second_valid;
  logic      [     ADDR_W-1:0] second_addr;
  logic      [     CODE_W-1:0] second_code;
  logic      [      PTR_W-1:0] child;

  always_comb begin
    rewritten = cmp_node_q;
    for (int unsigned i = 0; i < MAX_ENTRIES; i++) begin
      if (cmp_value_hit_q[i]) begin
        rewritten.entries[i].value = value_i;
      end
      if (cmp_aux_hit_q[i]) begin
        rewritten.entries[i].aux = value_i;
      end
    end
  end

  always_comb begin
    next_valid   = 1'b0;
    next_addr    = '0;
    next_code    = '0;
    second_valid = 1'b0;
    second_addr  = '0;
    second_code  = '0;
    child        = '0;
    for (int unsigned i = 0; i < MAX_ENTRIES; i++) begin
      first[i]  = cmp_above_q[i] && (i == 0 || !cmp_above_q[(i+MAX_ENTRIES-1)%MAX_ENTRIES]);
      second[i] = cmp_above_q[i] && i > 0 && first[(i+MAX_ENTRIES-1)%MAX_ENTRIES];
      next_valid |= first[i];
      next_addr |= {ADDR_W{first[i]}} & cmp_node_q.entries[i].addr;
      next_code |= {CODE_W{first[i]}} & cmp_node_q.entries[i].code;
      second_valid |= second[i];
      second_addr |= {ADDR_W{second[i]}} & cmp_node_q.entries[i].addr;
      second_code |= {CODE_W{second[i]}} & cmp_node_q.entries[i].code;
      child |= {PTR_W{first[i]}} & cmp_node_q.children[i];
    end
    if (!next_valid) begin
      child = cmp_node_q.children[cmp_node_q.count];
    end
  end

  // PATH BUFFER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_o <= '0;
    end else if (clear_i) begin
      seen_o <= '0;
    end else if (cmp_valid_q) begin
      seen_o[cmp_stage_q] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned stage = 0; stage < MAX_STAGES; stage++) begin
      if (cmp_valid_q && cmp_stage_q == STAGE_W'(stage)) begin
        bad_o[stage]          <= cmp_bad_q;
        ptr_o[stage]          <= cmp_ptr_q;
        node_o[stage]         <= rewritten;
        change_o[stage]       <= cmp_change_q;
        next_valid_o[stage]   <= next_valid;
        next_addr_o[stage]    <= next_addr;
        next_code_o[stage]    <= next_code;
        second_valid_o[stage] <= second_valid;
        second_addr_o[stage]  <= second_addr;
        second_code_o[stage]  <= second_code;
        child_o[stage]        <= child;
      end
    end
  end

  assign busy_o = tap_valid_q || cmp_valid_q;

  logic unused_ok;
  assign unused_ok = ^{tap_word.valid, tap_word.wave, tap_word.ecc};

  // ASSERTIONS
  // Lint reads the reset in disable iff as a synchronous use of rst_n.
  // verilator lint_off SYNCASYNCNET
`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(tap_hit))
  else $error("hem_walk_rewrite: two node taps of one probe in a cycle");

  assert property (@(posedge clk) disable iff (!rst_n) any_tap |-> !tap_valid_q)
  else $error("hem_walk_rewrite: taps of one probe in adjacent cycles");

  assert property (@(posedge clk) disable iff (!rst_n) cmp_valid_q && !cmp_bad_q |-> $onehot0(
      first
  ))
  else $error("hem_walk_rewrite: entries of a node out of order");
`endif
  // verilator lint_on SYNCASYNCNET

endmodule
