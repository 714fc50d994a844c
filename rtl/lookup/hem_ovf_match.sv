// One lane's overflow compare and longest-match reduction pipeline.
module hem_ovf_match
  import hem_pkg::*;
#(
    parameter hem_cfg_t CFG = HEM_CFG_FULL,
    localparam int unsigned ENTRIES = CFG.ovf_entries,
    localparam int unsigned KEY_BITS = CFG.ovf_key_w
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic            [  ENTRIES-1:0]               entry_valid_i,
    input  logic            [  ENTRIES-1:0][   VRF_W-1:0] entry_vrf_i,
    input  logic            [  ENTRIES-1:0][KEY_BITS-1:0] entry_prefix_i,
    input  logic            [  ENTRIES-1:0][KEY_BITS-1:0] entry_mask_i,
    input  logic            [  ENTRIES-1:0][   LEN_W-1:0] entry_len_i,
    input  logic            [  ENTRIES-1:0][   LEN_W-1:0] data_len_i,
    input  logic            [  ENTRIES-1:0][    NH_W-1:0] data_next_hop_i,
    input  hem_ovf_query_t                                query_i,
    input  logic                                          exact_i,
    input  logic            [    LEN_W-1:0]               exact_len_i,
    output hem_ovf_result_t                               result_o,
    output logic            [OVF_IDX_W-1:0]               index_o
);

  // REDUCTION SHAPE
  // The tree is cut into three register stages of about a third of its levels
  // each. Nodes are numbered as a heap: node 1 is the root and the leaves are
  // TREE_LEAVES..2*TREE_LEAVES-1.
  localparam int unsigned LEVELS = $clog2(ENTRIES);
  localparam int unsigned TREE_LEAVES = 1 << LEVELS;
  localparam int unsigned LEVELS_FIRST = (LEVELS + 2) / 3;
  localparam int unsigned LEVELS_SECOND = (LEVELS + 1) / 3;
  localparam int unsigned CUT_FIRST = LEVELS - LEVELS_FIRST;
  localparam int unsigned CUT_SECOND = CUT_FIRST - LEVELS_SECOND;

  typedef struct packed {
    logic                 hit;
    logic [LEN_W-1:0]     len;
    logic [NH_W-1:0]      next_hop;
    logic [OVF_IDX_W-1:0] index;
  } cand_t;

  // The longer match wins. On equal keys the lower index stays.
  function automatic cand_t pick(cand_t low, cand_t high);
    return ({high.hit, high.len} > {low.hit, low.len}) ? high : low;
  endfunction

  // COMPARE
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

  // REDUCTION TREE
  cand_t tree[1:2*TREE_LEAVES-1];

  for (genvar n = 1; n < 2 * TREE_LEAVES; n++) begin : g_node
    localparam int unsigned DEPTH = $clog2(n + 1) - 1;

    if (n >= TREE_LEAVES) begin : g_leaf
      localparam int unsigned LEAF = n - TREE_LEAVES;

      if (LEAF < ENTRIES) begin : g_entry
        // Lengths and next hops come from the delayed data copy.
        assign tree[n] = '{
                hit: match_q[LEAF],
                len: match_q[LEAF] ? data_len_i[LEAF] : '0,
                next_hop: match_q[LEAF] ? data_next_hop_i[LEAF] : '0,
                index: OVF_IDX_W'(LEAF)
            };
      end else begin : g_pad
        assign tree[n] = '0;
      end
    end else begin : g_inner
      cand_t winner;

      assign winner = pick(tree[2*n], tree[2*n+1]);

      if (DEPTH == CUT_FIRST || DEPTH == CUT_SECOND) begin : g_cut
        cand_t winner_q;

        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            winner_q <= '0;
          end else begin
            winner_q <= winner;
          end
        end

        assign tree[n] = winner_q;
      end else begin : g_comb
        assign tree[n] = winner;
      end
    end
  end

  // OUTPUT REGISTER
  cand_t best_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      best_q <= '0;
    end else begin
      best_q <= tree[1];
    end
  end

  assign result_o = '{hit: best_q.hit, len: best_q.len, next_hop: best_q.next_hop};
  assign index_o  = best_q.index;

  // ASSERTIONS
  // The reset in disable iff looks like a synchronous use of rst_n to lint.
  // verilator lint_off SYNCASYNCNET
`ifndef SYNTHESIS
  initial begin
    assert (ENTRIES >= 4 && ENTRIES <= (1 << OVF_IDX_W))
    else $error("hem_ovf_match: overflow entries %0d out of range", ENTRIES);
    assert (KEY_BITS >= 1 && KEY_BITS <= KEY_W)
    else $error("hem_ovf_match: overflow key width %0d out of range", KEY_BITS);
  end

  // An exact search matches at most one entry of a consistent table.
  assert property (@(posedge clk) disable iff (!rst_n) exact_i |-> $onehot0(match_d))
  else $error("hem_ovf_match: exact overflow search matched several entries");

  assert property (@(posedge clk) disable iff (!rst_n) exact_i |-> query_i.valid)
  else $error("hem_ovf_match: exact overflow search without a valid query");
`endif
  // verilator lint_on SYNCASYNCNET

endmodule
