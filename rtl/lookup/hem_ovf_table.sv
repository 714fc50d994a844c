// IPv6 overflow table for routes longer than the tree key.
module hem_ovf_table
  import hem_pkg::*;
#(
    parameter hem_cfg_t CFG = HEM_CFG_FULL
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  hem_ovf_query_t     [1:0] query_i,
    output hem_ovf_result_t    [1:0] result_o,
    input  hem_mnt_ovf_t             mnt_i,
    input  hem_ovf_probe_t           probe_i,
    output hem_ovf_probe_rsp_t       probe_rsp_o
);

  localparam int unsigned ENTRIES = CFG.ovf_entries;
  localparam int unsigned KEY_BITS = CFG.ovf_key_w;
  localparam int unsigned LEN_LOW = CFG.key_w6 + 1;
  localparam int unsigned CLASSES = KEY_W - CFG.key_w6;
  localparam int unsigned LEN_CLASS_W = CLASSES > 1 ? $clog2(CLASSES) : 1;
  // Entries hold routes longer than the tree key, so these top bits are
  // always compared and need no mask.
  localparam int unsigned FIXED_BITS = (CFG.key_w6 < KEY_BITS) ? CFG.key_w6 : KEY_BITS;
  localparam int unsigned MASK_BITS = KEY_BITS - FIXED_BITS;

  // WRITE REGISTER
  // A write lands one cycle late, as the searches register their queries
  // before the compare, so a search still meets the table as it was when
  // the search arrived.
  localparam int unsigned INDEX_W = ENTRIES > 1 ? $clog2(ENTRIES) : 1;

  typedef struct packed {
    logic                   valid;
    logic [VRF_W-1:0]       vrf;
    logic [KEY_BITS-1:0]    prefix;
    logic [LEN_CLASS_W-1:0] class_index;
    logic [NH_W-1:0]        next_hop;
  } stored_t;

  logic                  write_q;
  logic    [INDEX_W-1:0] write_index_q;
  stored_t               write_entry_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_q <= 1'b0;
    end else begin
      write_q <= mnt_i.write;
    end
  end

  // Writes stay below ENTRIES (asserted), so the index bits above a smaller
  // table are left unused.
  always_ff @(posedge clk) begin
    if (mnt_i.write) begin
      write_index_q <= mnt_i.index[INDEX_W-1:0];
      write_entry_q <= '{
          valid: mnt_i.entry.valid,
          vrf: mnt_i.entry.vrf,
          prefix: mnt_i.entry.prefix[KEY_W-1-:KEY_BITS],
          class_index: LEN_CLASS_W'(mnt_i.entry.len - LEN_W'(LEN_LOW)),
          next_hop: mnt_i.entry.next_hop
      };
    end
  end

  // ENTRY STORAGE
  // The compare reads the key part and the class of the entries, the longest
  // match a class copy one cycle later and the next hop copies two cycles
  // later. Each copy is written that many cycles after the key part, so every
  // read of a search sees the same table even when a write meets it.
  logic [ENTRIES-1:0]                  entry_valid_q;
  logic [ENTRIES-1:0][      VRF_W-1:0] entry_vrf_q;
  logic [ENTRIES-1:0][   KEY_BITS-1:0] entry_prefix_q;
  logic [ENTRIES-1:0][LEN_CLASS_W-1:0] entry_class_q;
  logic [ENTRIES-1:0][   KEY_BITS-1:0] entry_mask;
  logic [ENTRIES-1:0][LEN_CLASS_W-1:0] data_class_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid_q <= '0;
    end else if (write_q) begin
      entry_valid_q[write_index_q] <= write_entry_q.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (write_q) begin
      entry_vrf_q[write_index_q] <= write_entry_q.vrf;
      entry_prefix_q[write_index_q] <= write_entry_q.prefix;
      entry_class_q[write_index_q] <= write_entry_q.class_index;
    end
  end

  // LATE COPIES
  localparam int unsigned HOP_DELAY = 2;

  typedef struct packed {
    logic [INDEX_W-1:0] index;
    logic [NH_W-1:0]    next_hop;
  } late_write_t;

  logic        [  HOP_DELAY-1:0] late_write_q;
  late_write_t [  HOP_DELAY-1:0] late_q;
  logic        [LEN_CLASS_W-1:0] late_class_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_write_q <= '0;
    end else begin
      late_write_q <= {late_write_q[HOP_DELAY-2:0], write_q};
    end
  end

  always_ff @(posedge clk) begin
    if (write_q) begin
      late_q[0] <= '{index: write_index_q, next_hop: write_entry_q.next_hop};
      late_class_q <= write_entry_q.class_index;
    end
    for (int unsigned stage = 1; stage < HOP_DELAY; stage++) begin
      if (late_write_q[stage-1]) begin
        late_q[stage] <= late_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (late_write_q[0]) begin
      data_class_q[late_q[0].index] <= late_class_q;
    end
  end

  // PREFIX MASKS
  // A mask keeps the top len bits of the compared key. The top FIXED_BITS are
  // always compared, and the bits below them are decoded from the class of
  // each entry, once for both lanes.
  function automatic logic [MASK_BITS-1:0] low_mask(logic [LEN_CLASS_W-1:0] class_index);
    logic [MASK_BITS-1:0] mask;
    for (int unsigned b = 0; b < MASK_BITS; b++) begin
      mask[b] = LEN_LOW + 32'(class_index) + b >= KEY_BITS;
    end
    return mask;
  endfunction

  for (genvar e = 0; e < ENTRIES; e++) begin : g_mask
    assign entry_mask[e] = {{FIXED_BITS{1'b1}}, low_mask(entry_class_q[e])};
  end

  // COMPARE PORTS
  // Lane 0 is idle in the bubble, so the exact-match probe borrows its port.
  hem_ovf_query_t  [1:0]                port_query;
  logic            [1:0]                port_exact;
  hem_ovf_result_t [1:0]                port_result;
  // Only lane 0 carries probes, so lane 1's index is left unused.
  /* verilator lint_off UNUSEDSIGNAL */
  logic            [1:0][OVF_IDX_W-1:0] port_index;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    port_query = query_i;
    port_exact = 2'b00;
    if (probe_i.valid) begin
      port_query[0] = '{valid: 1'b1, vrf: probe_i.vrf, key: probe_i.prefix};
      port_exact[0] = 1'b1;
    end
  end

  logic [LEN_CLASS_W-1:0] exact_class;

  assign exact_class = LEN_CLASS_W'(probe_i.len - LEN_W'(LEN_LOW));

  for (genvar lane = 0; lane < 2; lane++) begin : g_port
    hem_ovf_match #(
        .CFG(CFG)
    ) u_match (
        .clk           (clk),
        .rst_n         (rst_n),
        .entry_valid_i (entry_valid_q),
        .entry_vrf_i   (entry_vrf_q),
        .entry_prefix_i(entry_prefix_q),
        .entry_mask_i  (entry_mask),
        .entry_class_i (entry_class_q),
        .data_class_i  (data_class_q),
        .hop_write_i   (late_write_q[HOP_DELAY-1]),
        .hop_index_i   (late_q[HOP_DELAY-1].index),
        .hop_data_i    (late_q[HOP_DELAY-1].next_hop),
        .query_i       (port_query[lane]),
        .exact_i       (port_exact[lane]),
        .exact_class_i (exact_class),
        .result_o      (port_result[lane]),
        .index_o       (port_index[lane])
    );
  end

  // PROBE TRACKING
  // The probe fields ride along so that the response can give the matched
  // entry, which equals the probe on its top len bits.
  hem_ovf_probe_t [OVF_CYCLES-1:0] probe_q;
  hem_ovf_probe_t                  probe_out;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      probe_q <= '0;
    end else begin
      probe_q[0] <= probe_i;
      for (int unsigned stage = 1; stage < OVF_CYCLES; stage++) begin
        probe_q[stage] <= probe_q[stage-1];
      end
    end
  end

  assign probe_out = probe_q[OVF_CYCLES-1];

  logic [KEY_W-1:0] probe_prefix_mask;

  // Key bits below the compared width are not stored.
  function automatic logic [KEY_W-1:0] stored_bits();
    logic [KEY_W-1:0] bits;
    for (int unsigned b = 0; b < KEY_W; b++) begin
      bits[b] = b + KEY_BITS >= KEY_W;
    end
    return bits;
  endfunction

  localparam logic [KEY_W-1:0] STORED_BITS = stored_bits();

  assign probe_prefix_mask = ~({KEY_W{1'b1}} >> probe_out.len) & STORED_BITS;

  // OUTPUTS
  always_comb begin
    result_o = port_result;
    if (probe_out.valid) begin
      result_o[0] = '0;
    end

    probe_rsp_o = '0;
    if (probe_out.valid) begin
      probe_rsp_o.valid = 1'b1;
      probe_rsp_o.wave  = probe_out.wave;
      probe_rsp_o.hit   = port_result[0].hit;
      if (port_result[0].hit) begin
        probe_rsp_o.index = port_index[0];
        probe_rsp_o.entry = '{
            valid: 1'b1,
            vrf: probe_out.vrf,
            prefix: probe_out.prefix & probe_prefix_mask,
            len: probe_out.len,
            next_hop: port_result[0].next_hop
        };
      end
    end
  end

  // ASSERTIONS
  // The reset in disable iff looks like a synchronous use of rst_n to lint.
  // verilator lint_off SYNCASYNCNET
`ifndef SYNTHESIS
  initial begin
    assert (OVF_CYCLES >= 2)
    else $error("hem_ovf_table: overflow latency %0d too short", OVF_CYCLES);
  end

  assert property (@(posedge clk) disable iff (!rst_n) probe_i.valid |-> !query_i[0].valid)
  else $error("hem_ovf_table: overflow probe met a lane 0 query");

  assert property (@(posedge clk) disable iff (!rst_n)
      mnt_i.write |-> !query_i[0].valid && !query_i[1].valid)
  else $error("hem_ovf_table: overflow write outside the bubble");

  assert property (@(posedge clk) disable iff (!rst_n) mnt_i.write |-> 32'(mnt_i.index) < ENTRIES)
  else $error("hem_ovf_table: overflow write index %0d out of range", mnt_i.index);

  assert property (@(posedge clk) disable iff (!rst_n)
      mnt_i.write && mnt_i.entry.valid |->
      mnt_i.entry.len > LEN_W'(CFG.key_w6) && mnt_i.entry.len <= LEN_W'(KEY_W))
  else $error("hem_ovf_table: overflow entry length %0d out of range", mnt_i.entry.len);

  assert property (@(posedge clk) disable iff (!rst_n)
      probe_i.valid |-> probe_i.len > LEN_W'(CFG.key_w6) && probe_i.len <= LEN_W'(KEY_W))
  else $error("hem_ovf_table: overflow probe length %0d out of range", probe_i.len);

  // One entry per {vrf, prefix, len}: a write must not duplicate another entry.
  always @(posedge clk) begin
    if (rst_n && write_q && write_entry_q.valid) begin
      for (int unsigned e = 0; e < ENTRIES; e++) begin
        if (INDEX_W'(e) != write_index_q && entry_valid_q[e]
            && entry_vrf_q[e] == write_entry_q.vrf && entry_class_q[e] == write_entry_q.class_index
            && ((entry_prefix_q[e] ^ write_entry_q.prefix) & entry_mask[e]) == '0) begin
          $error("hem_ovf_table: overflow write %0d duplicates entry %0d", write_index_q, e);
        end
      end
    end
  end
`endif
  // verilator lint_on SYNCASYNCNET

endmodule
