// Capture of one lane's probe path: root, default, leaf word and internal-node checks.
module hem_path_capture
  import hem_pkg::*;
#(
    parameter hem_cfg_t CFG = HEM_CFG_FULL,
    parameter bit KEEP_NODES = 1'b1  // keep the leaf word and check internal nodes
) (
    input logic clk,
    input logic rst_n,
    input logic clear_i,  // probe wave accepted
    input logic enable_i,  // probe wave in flight
    input logic family_i,
    input logic [ADDR_W-1:0] start_addr_i,
    input logic [ADDR_W-1:0] bound_addr_i,
    input logic bound_valid_i,
    input logic [CODE_W-1:0] len_i,
    input hem_tap_root_t tap_root_i,
    input hem_tap_default_t tap_default_i,
    input hem_tap_node_t [1:0][MAX_STAGES-1:0] tap_node_i,
    input hem_probe_rsp_t probe_rsp_i,
    output logic root_seen_o,
    output hem_root_t root_o,
    output logic default_seen_o,
    output hem_default_t default_o,
    output logic leaf_seen_o,
    output logic leaf_tap_o,  // leaf word on the tap now
    output hem_node_t leaf_tap_node_o,
    output logic [PTR_W-1:0] leaf_ptr_o,
    output hem_node_t leaf_o,
    output logic inner_busy_o,
    output logic inner_touch_o,  // entry address in [s, e+1]
    output logic inner_match_o,  // entry {s, L}
    output logic rsp_seen_o,
    output hem_probe_rsp_t rsp_o
);

  localparam int unsigned LEAF_STAGE = CFG.stages - 1;

  // TAP SELECT
  // One probe reads one node per stage, three cycles apart, so at most one
  // tap of the lane is valid in a cycle.
  logic                           inner_tap;
  logic                           leaf_tap;
  hem_tap_node_t                  inner_word;
  hem_tap_node_t                  leaf_word;
  logic          [MAX_STAGES-1:0] tap_valid;

  always_comb begin
    inner_tap  = 1'b0;
    inner_word = '0;
    tap_valid  = '0;
    for (int unsigned stage = 0; stage < LEAF_STAGE; stage++) begin
      tap_valid[stage] = tap_node_i[family_i][stage].valid;
      if (enable_i && tap_valid[stage]) begin
        inner_tap = 1'b1;
        inner_word |= tap_node_i[family_i][stage];
      end
    end
    tap_valid[LEAF_STAGE] = tap_node_i[family_i][LEAF_STAGE].valid;
    leaf_tap = enable_i && tap_valid[LEAF_STAGE];
    leaf_word = tap_node_i[family_i][LEAF_STAGE];
  end

  assign leaf_tap_o      = leaf_tap;
  assign leaf_tap_node_o = leaf_word.node;

  // ROOT, DEFAULT AND RESPONSE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      root_seen_o    <= 1'b0;
      default_seen_o <= 1'b0;
      rsp_seen_o     <= 1'b0;
      leaf_seen_o    <= 1'b0;
    end else if (clear_i) begin
      root_seen_o    <= 1'b0;
      default_seen_o <= 1'b0;
      rsp_seen_o     <= 1'b0;
      leaf_seen_o    <= 1'b0;
    end else begin
      if (enable_i && tap_root_i.valid) begin
        root_seen_o <= 1'b1;
      end
      if (enable_i && tap_default_i.valid) begin
        default_seen_o <= 1'b1;
      end
      if (enable_i && probe_rsp_i.valid) begin
        rsp_seen_o <= 1'b1;
      end
      if (leaf_tap) begin
        leaf_seen_o <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (enable_i && tap_root_i.valid) begin
      root_o <= tap_root_i.root;
    end
    if (enable_i && tap_default_i.valid) begin
      default_o <= tap_default_i.dflt;
    end
    if (enable_i && probe_rsp_i.valid) begin
      rsp_o <= probe_rsp_i;
    end
    if (leaf_tap) begin
      leaf_ptr_o <= leaf_word.ptr;
    end
  end

  if (KEEP_NODES) begin : g_nodes
    // LEAF WORD
    // The count is cleared with the wave so that an empty tree edits an
    // empty leaf.
    logic       [    COUNT_W-1:0] leaf_count_q;
    hem_entry_t [MAX_ENTRIES-1:0] leaf_entries_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        leaf_count_q <= '0;
      end else if (clear_i) begin
        leaf_count_q <= '0;
      end else if (leaf_tap) begin
        leaf_count_q <= leaf_word.node.count;
      end
    end

    always_ff @(posedge clk) begin
      if (leaf_tap) begin
        leaf_entries_q <= leaf_word.node.entries;
      end
    end

    // Leaves carry no children, so none are kept.
    assign leaf_o = '{count: leaf_count_q, entries: leaf_entries_q, children: '0};

    // INTERNAL NODE CHECKS
    logic                         inner_valid_q;
    logic       [    COUNT_W-1:0] inner_count_q;
    hem_entry_t [MAX_ENTRIES-1:0] inner_entries_q;
    logic       [MAX_ENTRIES-1:0] touch;
    logic       [MAX_ENTRIES-1:0] match;

    always_ff @(posedge clk) begin
      if (inner_tap) begin
        inner_count_q   <= inner_word.node.count;
        inner_entries_q <= inner_word.node.entries;
      end
    end

    always_comb begin
      for (int unsigned i = 0; i < MAX_ENTRIES; i++) begin
        logic              used;
        logic [ADDR_W-1:0] addr;
        addr     = inner_entries_q[i].addr;
        used     = COUNT_W'(i) < inner_count_q;
        touch[i] = used && addr >= start_addr_i && (!bound_valid_i || addr <= bound_addr_i);
        match[i] = used && addr == start_addr_i && inner_entries_q[i].code == len_i;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        inner_valid_q <= 1'b0;
        inner_touch_o <= 1'b0;
        inner_match_o <= 1'b0;
      end else if (clear_i) begin
        inner_valid_q <= 1'b0;
        inner_touch_o <= 1'b0;
        inner_match_o <= 1'b0;
      end else begin
        inner_valid_q <= inner_tap;
        if (inner_valid_q) begin
          inner_touch_o <= inner_touch_o || |touch;
          inner_match_o <= inner_match_o || |match;
        end
      end
    end

    assign inner_busy_o = inner_valid_q;
  end else begin : g_no_nodes
    logic unused_checks;

    assign leaf_o = '0;
    assign inner_busy_o = 1'b0;
    assign inner_touch_o = 1'b0;
    assign inner_match_o = 1'b0;
    assign unused_checks = ^{inner_tap, inner_word, start_addr_i, bound_addr_i, bound_valid_i, len_i};
  end

  logic unused_tap;
  assign unused_tap = ^{leaf_word.valid, leaf_word.wave, leaf_word.ecc, tap_root_i.wave,
                        tap_root_i.ecc, tap_default_i.wave, tap_default_i.ecc};

  // ASSERTIONS
  // Lint reads the reset in disable iff as a synchronous use of rst_n.
  // verilator lint_off SYNCASYNCNET
`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) enable_i |-> $onehot0(tap_valid))
  else $error("hem_path_capture: two node taps of one lane in a cycle");

  assert property (@(posedge clk) disable iff (!rst_n)
      leaf_tap |-> leaf_word.node.count <= COUNT_W'(max_entries(
      CFG, family_i
  )))
  else $error("hem_path_capture: leaf count %0d above the family's maximum", leaf_word.node.count);

  assert property (@(posedge clk) disable iff (!rst_n) leaf_tap |-> !leaf_seen_o)
  else $error("hem_path_capture: second leaf tap in one probe wave");
`endif

endmodule
