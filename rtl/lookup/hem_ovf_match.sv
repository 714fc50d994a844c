// One lane's overflow compare and longest-match pipeline.
module hem_ovf_match
  import hem_pkg::*;
#(
    parameter hem_cfg_t CFG = HEM_CFG_FULL,
    localparam int unsigned ENTRIES = CFG.ovf_entries,
    localparam int unsigned KEY_BITS = CFG.ovf_key_w,
    localparam int unsigned CLASSES = KEY_W - CFG.key_w6,
    localparam int unsigned LEN_CLASS_W = CLASSES > 1 ? $clog2(CLASSES) : 1,
    localparam int unsigned INDEX_W = ENTRIES > 1 ? $clog2(ENTRIES) : 1
) (
    input logic clk,
    input logic rst_n,
    input logic [ENTRIES-1:0] entry_valid_i,
    input logic [ENTRIES-1:0][VRF_W-1:0] entry_vrf_i,
    input logic [ENTRIES-1:0][KEY_BITS-1:0] entry_prefix_i,
    input logic [ENTRIES-1:0][KEY_BITS-1:0] entry_mask_i,
    input logic [ENTRIES-1:0][LEN_CLASS_W-1:0] entry_class_i,
    input logic [ENTRIES-1:0][LEN_CLASS_W-1:0] data_class_i,  // read one cycle later
    input logic hop_write_i,  // two cycles after the entry write
    input logic [INDEX_W-1:0] hop_index_i,
    input logic [NH_W-1:0] hop_data_i,
    input hem_ovf_query_t query_i,
    input logic exact_i,
    input logic [LEN_CLASS_W-1:0] exact_class_i,
    output hem_ovf_result_t result_o,
    output logic [OVF_IDX_W-1:0] index_o
);

  // LENGTH CLASSES
  // Entries hold routes longer than the tree key, so every length lies in
  // [LEN_LOW, KEY_W] and is stored as its class, the length less LEN_LOW.
  // Two entries that match one key have different lengths, because the table
  // holds one entry per {vrf, prefix, len}, so the longest match is the one
  // matching entry of the highest class.
  localparam int unsigned LEN_LOW = CFG.key_w6 + 1;

  // QUERY REGISTER
  // Stage 1 registers the query, so that its fan-out to every entry has a
  // cycle of its own.
  logic                   query_valid_q;
  logic [      VRF_W-1:0] query_vrf_q;
  logic [   KEY_BITS-1:0] query_key_q;
  logic                   exact_q;
  logic [LEN_CLASS_W-1:0] exact_class_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      query_valid_q <= 1'b0;
      exact_q       <= 1'b0;
    end else begin
      query_valid_q <= query_i.valid;
      exact_q       <= exact_i;
    end
  end

  always_ff @(posedge clk) begin
    query_vrf_q   <= query_i.vrf;
    query_key_q   <= query_i.key[KEY_W-1-:KEY_BITS];
    exact_class_q <= exact_class_i;
  end

  // COMPARE
  // Stage 2 registers the match of every entry.
  logic [ENTRIES-1:0] match_d;
  logic [ENTRIES-1:0] match_q;

  for (genvar e = 0; e < ENTRIES; e++) begin : g_compare
    logic vrf_equal;
    logic prefix_equal;
    logic class_equal;

    assign vrf_equal = entry_vrf_i[e] == query_vrf_q;
    assign prefix_equal = ~|((entry_prefix_i[e] ^ query_key_q) & entry_mask_i[e]);
    assign class_equal = !exact_q || (entry_class_i[e] == exact_class_q);
    assign match_d[e] = query_valid_q && entry_valid_i[e] && vrf_equal && prefix_equal && class_equal;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      match_q <= '0;
    end else begin
      match_q <= match_d;
    end
  end

  // LONGEST MATCH TREE
  // Stage 3 keeps the matching entry of the higher class at each node of a
  // binary tree. Node k has children 2k and 2k+1, and the leaves are nodes
  // ENTRIES to 2 ENTRIES - 1.
  typedef struct packed {
    logic                   hit;
    logic [LEN_CLASS_W-1:0] class_index;
    logic [INDEX_W-1:0]     index;
  } best_t;

  function automatic best_t longer(best_t left, best_t right);
    if (right.hit && (!left.hit || right.class_index > left.class_index)) begin
      return right;
    end
    return left;
  endfunction

  best_t [2*ENTRIES-1:1] node;

  for (genvar e = 0; e < ENTRIES; e++) begin : g_leaf
    assign node[ENTRIES+e] = '{
            hit: match_q[e],
            class_index: data_class_i[e],
            index: INDEX_W'(e)
        };
  end

  for (genvar k = 1; k < ENTRIES; k++) begin : g_node
    assign node[k] = longer(node[2*k], node[2*k+1]);
  end

  // NEXT HOPS
  // Stage 3 also reads the next hop of the winner from the lane's own copy.
  // The copy is written two cycles after the entry, in the cycle in which the
  // first search behind the write reads it, and a read of the word written
  // in that cycle takes the written data from a register.
  best_t            best;
  best_t            best_q;
  logic  [NH_W-1:0] hop_read;
  logic             hop_bypass_q;
  logic  [NH_W-1:0] hop_bypass_data_q;
  logic  [NH_W-1:0] best_hop;

  assign best = node[1];

  // The reset reaches the RAM on a net of its own, because Verilator lets the
  // default value of the wrapper's reset port override a variable tied to it.
  logic hop_rst_n;
  assign hop_rst_n = rst_n;

  hem_ram_1r1w #(
      .WIDTH(NH_W),
      .DEPTH(ENTRIES)
  ) u_hops (
      .clk      (clk),
      .rst_n    (hop_rst_n),
      .rd_en_i  (best.hit),
      .rd_addr_i(best.index),
      .rd_data_o(hop_read),
      .wr_en_i  (hop_write_i),
      .wr_addr_i(hop_index_i),
      .wr_data_i(hop_data_i)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      best_q       <= '0;
      hop_bypass_q <= 1'b0;
    end else begin
      best_q       <= best;
      hop_bypass_q <= best.hit && hop_write_i && best.index == hop_index_i;
    end
  end

  always_ff @(posedge clk) begin
    if (hop_write_i) begin
      hop_bypass_data_q <= hop_data_i;
    end
  end

  assign best_hop = (hop_read & {NH_W{!hop_bypass_q}}) | (hop_bypass_data_q & {NH_W{hop_bypass_q}});

  // OUTPUT REGISTER
  // Stage 4 registers the result.
  hem_ovf_result_t                 result_q;
  logic            [OVF_IDX_W-1:0] index_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_q <= '0;
      index_q  <= '0;
    end else begin
      result_q <= '{
          hit: best_q.hit,
          len: best_q.hit ? LEN_W'(LEN_LOW) + LEN_W'(best_q.class_index) : '0,
          next_hop: best_q.hit ? best_hop : '0
      };
      index_q <= best_q.hit ? OVF_IDX_W'(best_q.index) : '0;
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
  assert property (@(posedge clk) disable iff (!rst_n) exact_q |-> $onehot0(match_d))
  else $error("hem_ovf_match: exact overflow search matched several entries");

  assert property (@(posedge clk) disable iff (!rst_n) exact_i |-> query_i.valid)
  else $error("hem_ovf_match: exact overflow search without a valid query");

  // The longest match is a single entry: no two matches share its class.
  int unsigned longest_ties;

  always_comb begin
    int unsigned top;
    top = 0;
    longest_ties = 0;
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      if (match_q[e] && 32'(data_class_i[e]) >= top) begin
        longest_ties = (32'(data_class_i[e]) == top && longest_ties != 0) ? longest_ties + 1 : 1;
        top = 32'(data_class_i[e]);
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) match_q != '0 |-> longest_ties <= 1)
  else $error("hem_ovf_match: longest overflow match is not a single entry");

  assert property (@(posedge clk) disable iff (!rst_n) match_q != '0 |=> best_q.hit)
  else $error("hem_ovf_match: overflow match lost in the longest-match tree");
`endif
  // verilator lint_on SYNCASYNCNET

endmodule
