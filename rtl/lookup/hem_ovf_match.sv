// One lane's overflow compare and longest-match pipeline.
module hem_ovf_match
  import hem_pkg::*;
#(
    parameter hem_cfg_t CFG = HEM_CFG_FULL,
    localparam int unsigned ENTRIES = CFG.ovf_entries,
    localparam int unsigned KEY_BITS = CFG.ovf_key_w
) (
    input logic clk,
    input logic rst_n,
    input logic [ENTRIES-1:0] entry_valid_i,
    input logic [ENTRIES-1:0][VRF_W-1:0] entry_vrf_i,
    input logic [ENTRIES-1:0][KEY_BITS-1:0] entry_prefix_i,
    input logic [ENTRIES-1:0][KEY_BITS-1:0] entry_mask_i,
    input logic [ENTRIES-1:0][LEN_W-1:0] entry_len_i,
    input logic [ENTRIES-1:0][LEN_W-1:0] data_len_i,  // read one cycle later
    input logic [ENTRIES-1:0][LEN_W-1:0] out_len_i,  // read three cycles later
    input logic [ENTRIES-1:0][NH_W-1:0] out_next_hop_i,  // read three cycles later
    input hem_ovf_query_t query_i,
    input logic exact_i,
    input logic [LEN_W-1:0] exact_len_i,
    output hem_ovf_result_t result_o,
    output logic [OVF_IDX_W-1:0] index_o
);

  // LENGTH CLASSES
  // Entries hold routes longer than the tree key, so every length lies in
  // [LEN_LOW, KEY_W]. Two entries that match one key have different lengths,
  // because the table holds one entry per {vrf, prefix, len}. The longest
  // match is therefore found per length class and then picked out alone.
  localparam int unsigned LEN_LOW = CFG.key_w6 + 1;
  localparam int unsigned CLASSES = KEY_W - CFG.key_w6;

  // COMPARE
  // Stage 1 registers the match of every entry.
  logic [KEY_BITS-1:0] query_key;
  logic [ ENTRIES-1:0] match_d;
  logic [ ENTRIES-1:0] match_q;

  assign query_key = query_i.key[KEY_W-1-:KEY_BITS];

  for (genvar e = 0; e < ENTRIES; e++) begin : g_compare
    logic vrf_equal;
    logic prefix_equal;
    logic len_equal;

    assign vrf_equal = entry_vrf_i[e] == query_i.vrf;
    assign prefix_equal = ~|((entry_prefix_i[e] ^ query_key) & entry_mask_i[e]);
    assign len_equal = !exact_i || (entry_len_i[e] == exact_len_i);
    assign match_d[e] = query_i.valid && entry_valid_i[e] && vrf_equal && prefix_equal && len_equal;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      match_q <= '0;
    end else begin
      match_q <= match_d;
    end
  end

  // HITS PER LENGTH
  // Stage 2 ORs the matches of each length class over all entries.
  logic [CLASSES-1:0] class_hit;
  logic [CLASSES-1:0] class_hit_q;
  logic [ENTRIES-1:0] match_q2;

  function automatic logic [CLASSES-1:0] class_of(logic [LEN_W-1:0] len);
    logic [CLASSES-1:0] onehot;
    for (int unsigned c = 0; c < CLASSES; c++) begin
      onehot[c] = len == LEN_W'(LEN_LOW + c);
    end
    return onehot;
  endfunction

  always_comb begin
    class_hit = '0;
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      class_hit = class_hit | (class_of(data_len_i[e]) & {CLASSES{match_q[e]}});
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      class_hit_q <= '0;
      match_q2    <= '0;
    end else begin
      class_hit_q <= class_hit;
      match_q2    <= match_q;
    end
  end

  // LONGEST LENGTH
  // Stage 3 keeps the highest class that hit, as a one-hot, and encodes it.
  logic [CLASSES-1:0] class_top;
  logic               best_hit;
  logic [  LEN_W-1:0] best_len;
  logic               best_hit_q;
  logic [  LEN_W-1:0] best_len_q;
  logic [ENTRIES-1:0] match_q3;

  for (genvar c = 0; c < CLASSES; c++) begin : g_top
    if (c == CLASSES - 1) begin : g_last
      assign class_top[c] = class_hit_q[c];
    end else begin : g_below
      assign class_top[c] = class_hit_q[c] && class_hit_q[CLASSES-1:c+1] == '0;
    end
  end

  // Classes whose length has bit b set.
  function automatic logic [CLASSES-1:0] len_bit_set(int unsigned b);
    logic [CLASSES-1:0] set;
    for (int unsigned c = 0; c < CLASSES; c++) begin
      set[c] = (((LEN_LOW + c) >> b) & 1) != 0;
    end
    return set;
  endfunction

  for (genvar b = 0; b < LEN_W; b++) begin : g_len
    localparam logic [CLASSES-1:0] LEN_SET = len_bit_set(b);

    assign best_len[b] = |(class_top & LEN_SET);
  end

  assign best_hit = class_hit_q != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      best_hit_q <= 1'b0;
      best_len_q <= '0;
      match_q3   <= '0;
    end else begin
      best_hit_q <= best_hit;
      best_len_q <= best_len;
      match_q3   <= match_q2;
    end
  end

  // WINNER
  // Stage 4 picks out the one matching entry of the longest length. The
  // select is one-hot, so the next hop and index are ORed over the entries.
  logic [ENTRIES-1:0]   winner;
  logic [   NH_W-1:0]   winner_next_hop;
  logic [OVF_IDX_W-1:0] winner_index;

  always_comb begin
    winner_next_hop = '0;
    winner_index = '0;
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      winner[e] = match_q3[e] && out_len_i[e] == best_len_q;
      winner_next_hop = winner_next_hop | (out_next_hop_i[e] & {NH_W{winner[e]}});
      winner_index = winner_index | (OVF_IDX_W'(e) & {OVF_IDX_W{winner[e]}});
    end
  end

  // OUTPUT REGISTER
  hem_ovf_result_t                 result_q;
  logic            [OVF_IDX_W-1:0] index_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_q <= '0;
      index_q  <= '0;
    end else begin
      result_q <= '{
          hit: best_hit_q,
          len: best_hit_q ? best_len_q : '0,
          next_hop: best_hit_q ? winner_next_hop : '0
      };
      index_q <= best_hit_q ? winner_index : '0;
    end
  end

  assign result_o = result_q;
  assign index_o  = index_q;

  // ASSERTIONS
  // The reset in disable iff looks like a synchronous use of rst_n to lint.
  // verilator lint_off SYNCASYNCNET
`ifndef SYNTHESIS
  initial begin
    assert (ENTRIES >= 4 && ENTRIES <= (1 << OVF_IDX_W))
    else $error("hem_ovf_match: overflow entries %0d out of range", ENTRIES);
    assert (KEY_BITS >= 1 && KEY_BITS <= KEY_W)
    else $error("hem_ovf_match: overflow key width %0d out of range", KEY_BITS);
    assert (OVF_CYCLES == 4)
    else $error("hem_ovf_match: the pipeline has four stages, not %0d", OVF_CYCLES);
  end

  // An exact search matches at most one entry of a consistent table.
  assert property (@(posedge clk) disable iff (!rst_n) exact_i |-> $onehot0(match_d))
  else $error("hem_ovf_match: exact overflow search matched several entries");

  assert property (@(posedge clk) disable iff (!rst_n) exact_i |-> query_i.valid)
  else $error("hem_ovf_match: exact overflow search without a valid query");

  // Every match lies in a length class, and the winner is one entry.
  assert property (@(posedge clk) disable iff (!rst_n) match_q != '0 |-> class_hit != '0)
  else $error("hem_ovf_match: overflow match with a length outside the classes");

  assert property (@(posedge clk) disable iff (!rst_n) best_hit_q |-> $onehot(winner))
  else $error("hem_ovf_match: longest overflow match is not a single entry");
`endif
  // verilator lint_on SYNCASYNCNET

endmodule
