// Unit testbench of the overflow table against a linear longest-match model.
module tb;
  import hem_pkg::*;

`ifdef TB_CFG_PROOF
  localparam hem_cfg_t CFG = HEM_CFG_PROOF;
`else
  localparam hem_cfg_t CFG = HEM_CFG_REDUCED;
`endif
  localparam int N = CFG.ovf_entries;
  localparam int KEY_BITS = CFG.ovf_key_w;
  localparam int MIN_LEN = CFG.key_w6 + 1;
  localparam int VRFS = 4;  // few VRFs, so that searches hit
  localparam int BASES = 8;  // prefixes grow from a few base addresses
  localparam int FILL_CYCLES = 2 * N;
  localparam int RUN_CYCLES = 12000;
  localparam int PIPE = 8;  // expected-result ring, deeper than OVF_CYCLES

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // DUT
  hem_ovf_query_t [1:0] query = '0;
  hem_ovf_result_t [1:0] result;
  hem_mnt_ovf_t mnt = '0;
  hem_ovf_probe_t probe = '0;
  hem_ovf_probe_rsp_t probe_rsp;

  hem_ovf_table #(
      .CFG(CFG)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .query_i    (query),
      .result_o   (result),
      .mnt_i      (mnt),
      .probe_i    (probe),
      .probe_rsp_o(probe_rsp)
  );

  // CHECK COUNTS
  int passed = 0;
  int failed = 0;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL at %0t: %s", $time, what);
    end
  endfunction

  // REFERENCE TABLE
  logic             ref_valid [    N];
  logic [VRF_W-1:0] ref_vrf   [    N];
  logic [KEY_W-1:0] ref_prefix[    N];
  logic [KEY_W-1:0] ref_mask  [    N];
  logic [LEN_W-1:0] ref_len   [    N];
  logic [ NH_W-1:0] ref_nh    [    N];
  logic [KEY_W-1:0] bases     [BASES];

  // Top len bits, and never more than the compared key bits.
  function automatic logic [KEY_W-1:0] top_mask(int len);
    logic [KEY_W-1:0] mask;
    mask = '0;
    for (int b = 0; b < KEY_W; b++) begin
      if (KEY_W - 1 - b < len && KEY_W - 1 - b < KEY_BITS) begin
        mask[b] = 1'b1;
      end
    end
    return mask;
  endfunction

  function automatic int longest_match(logic [VRF_W-1:0] vrf, logic [KEY_W-1:0] key);
    int best;
    best = -1;
    for (int e = 0; e < N; e++) begin
      if (ref_valid[e] && ref_vrf[e] == vrf && ((ref_prefix[e] ^ key) & ref_mask[e]) == '0) begin
        if (best < 0 || ref_len[e] > ref_len[best]) begin
          best = e;
        end
      end
    end
    return best;
  endfunction

  function automatic int exact_match(hem_ovf_probe_t search);
    for (int e = 0; e < N; e++) begin
      if (ref_valid[e] && ref_vrf[e] == search.vrf && ref_len[e] == search.len
          && ((ref_prefix[e] ^ search.prefix) & ref_mask[e]) == '0) begin
        return e;
      end
    end
    return -1;
  endfunction

  function automatic hem_ovf_result_t expect_result(hem_ovf_query_t q);
    int best;
    hem_ovf_result_t r;
    r = '0;
    if (q.valid) begin
      best = longest_match(q.vrf, q.key);
      if (best >= 0) begin
        r = '{hit: 1'b1, len: ref_len[best], next_hop: ref_nh[best]};
      end
    end
    return r;
  endfunction

  function automatic hem_ovf_probe_rsp_t expect_probe(hem_ovf_probe_t search);
    int e;
    hem_ovf_probe_rsp_t r;
    r = '0;
    if (search.valid) begin
      r.valid = 1'b1;
      e = exact_match(search);
      if (e >= 0) begin
        r.hit = 1'b1;
        r.index = OVF_IDX_W'(e);
        r.entry = '{
            valid: 1'b1,
            vrf: ref_vrf[e],
            prefix: ref_prefix[e] & ref_mask[e],
            len: ref_len[e],
            next_hop: ref_nh[e]
        };
      end
    end
    return r;
  endfunction

  // Two writes may not hold the same {vrf, prefix, len}: a clash becomes a delete.
  function automatic hem_mnt_ovf_t make_write(int index, hem_ovf_entry_t entry);
    hem_mnt_ovf_t w;
    w = '{write: 1'b1, index: OVF_IDX_W'(index), entry: entry};
    if (entry.valid) begin
      for (int e = 0; e < N; e++) begin
        if (e != index && ref_valid[e] && ref_vrf[e] == entry.vrf && ref_len[e] == entry.len
            && ((ref_prefix[e] ^ entry.prefix) & ref_mask[e]) == '0) begin
          w.entry.valid = 1'b0;
        end
      end
    end
    return w;
  endfunction

  // The write index is as wide as the largest table; the design asserts that
  // it stays below the entries of this one.
  /* verilator lint_off WIDTHTRUNC */
  function automatic void apply_write(hem_mnt_ovf_t w);
    if (w.write) begin
      ref_valid[w.index] = w.entry.valid;
      ref_vrf[w.index] = w.entry.vrf;
      ref_prefix[w.index] = w.entry.prefix;
      ref_len[w.index] = w.entry.len;
      ref_mask[w.index] = top_mask(int'(w.entry.len));
      ref_nh[w.index] = w.entry.next_hop;
    end
  endfunction
  /* verilator lint_on WIDTHTRUNC */

  // STIMULUS
  function automatic logic [KEY_W-1:0] random_key();
    return {$urandom, $urandom, $urandom, $urandom};
  endfunction

  // A base address with random bits below a random cut.
  function automatic logic [KEY_W-1:0] near_base();
    int cut;
    cut = MIN_LEN - 1 + int'($urandom_range(KEY_W - MIN_LEN + 1));
    return bases[$urandom_range(BASES-1)] ^ (random_key() & ~top_mask(cut));
  endfunction

  function automatic hem_ovf_entry_t random_entry();
    hem_ovf_entry_t entry;
    entry.valid = ($urandom_range(9) != 0);
    entry.vrf = VRF_W'($urandom_range(VRFS - 1));
    entry.len = LEN_W'(MIN_LEN + int'($urandom_range(KEY_W - MIN_LEN)));
    entry.prefix = near_base();
    // Bits below the length are don't-care; clear them half of the time.
    if ($urandom_range(1) == 0) begin
      entry.prefix &= top_mask(int'(entry.len));
    end
    entry.next_hop = NH_W'($urandom);
    return entry;
  endfunction

  // A key under an entry, or near a base.
  function automatic hem_ovf_query_t key_from(int index);
    hem_ovf_query_t q;
    q.valid = 1'b1;
    q.vrf   = ref_vrf[index];
    q.key   = (ref_prefix[index] & ref_mask[index]) | (random_key() & ~ref_mask[index]);
    return q;
  endfunction

  function automatic hem_ovf_query_t random_query();
    hem_ovf_query_t q;
    int pick;
    pick = int'($urandom_range(N - 1));
    if ($urandom_range(2) == 0 && ref_valid[pick]) begin
      q = key_from(pick);
    end else begin
      q.valid = 1'b1;
      q.vrf   = VRF_W'($urandom_range(VRFS - 1));
      q.key   = near_base();
    end
    return q;
  endfunction

  function automatic hem_ovf_probe_t random_probe(int focus);
    hem_ovf_probe_t p;
    int pick;
    int bit_index;
    pick = ($urandom_range(1) == 0) ? focus : int'($urandom_range(N - 1));
    p = '{valid: 1'b1, wave: '0, vrf: ref_vrf[pick], prefix: ref_prefix[pick], len: ref_len[pick]};
    case ($urandom_range(
        5
    ))
      0: p.len = LEN_W'(MIN_LEN + int'($urandom_range(KEY_W - MIN_LEN)));
      1: p.vrf = VRF_W'($urandom_range(VRFS - 1));
      2: begin
        bit_index = KEY_W - 1 - int'($urandom_range(KEY_BITS - 1));
        p.prefix[bit_index] = !p.prefix[bit_index];
      end
      3: p.prefix = (p.prefix & ref_mask[pick]) | (random_key() & ~ref_mask[pick]);
      default: ;
    endcase
    if (p.len < LEN_W'(MIN_LEN)) begin
      p.len = LEN_W'(MIN_LEN);
    end
    return p;
  endfunction

  // EXPECTED RESULTS
  hem_ovf_result_t expect_ring[PIPE][2];
  hem_ovf_probe_rsp_t expect_probe_ring[PIPE];
  int cycle = 0;
  int checked_from = 0;  // first cycle whose outputs are predicted

  int lookups = 0;
  int lookup_hits[2] = '{0, 0};
  int probe_hits = 0;
  int probe_misses = 0;
  int bubble_changes = 0;  // searches just ahead of a write whose answer it changes
  hem_ovf_query_t [1:0] last_query;

  task automatic check_outputs();
    int slot;
    if (cycle - OVF_CYCLES >= checked_from) begin
      slot = (cycle - OVF_CYCLES) % PIPE;
      for (int lane = 0; lane < 2; lane++) begin
        check(result[lane].hit == expect_ring[slot][lane].hit, $sformatf(
              "lane %0d hit %0b expected %0b", lane, result[lane].hit, expect_ring[slot][lane].hit
              ));
        if (expect_ring[slot][lane].hit) begin
          check(result[lane] == expect_ring[slot][lane], $sformatf(
                "lane %0d result %0d/%0h expected %0d/%0h",
                lane,
                result[lane].len,
                result[lane].next_hop,
                expect_ring[slot][lane].len,
                expect_ring[slot][lane].next_hop
                ));
          lookup_hits[lane]++;
        end
      end
      check(probe_rsp.valid == expect_probe_ring[slot].valid, $sformatf(
            "probe response valid %0b expected %0b", probe_rsp.valid, expect_probe_ring[slot].valid
            ));
      if (expect_probe_ring[slot].valid) begin
        check(probe_rsp.hit == expect_probe_ring[slot].hit, $sformatf(
              "probe hit %0b expected %0b", probe_rsp.hit, expect_probe_ring[slot].hit));
        if (expect_probe_ring[slot].hit) begin
          check(probe_rsp == expect_probe_ring[slot], $sformatf(
                "probe index %0d next hop %0h, expected %0d %0h",
                probe_rsp.index,
                probe_rsp.entry.next_hop,
                expect_probe_ring[slot].index,
                expect_probe_ring[slot].entry.next_hop
                ));
          probe_hits++;
        end else begin
          probe_misses++;
        end
      end
    end
  endtask

  // Predict this cycle's outputs, then let the write of the cycle land.
  task automatic predict_and_write();
    int slot;
    slot = cycle % PIPE;
    for (int lane = 0; lane < 2; lane++) begin
      expect_ring[slot][lane] = expect_result(query[lane]);
      if (query[lane].valid) begin
        lookups++;
      end
    end
    expect_probe_ring[slot] = expect_probe(probe);
    apply_write(mnt);
  endtask

  // One cycle: inputs were set after the last edge, outputs are checked now.
  task automatic step();
    predict_and_write();
    @(posedge clk);
    #1;
    cycle++;
    check_outputs();
  endtask

  task automatic idle_inputs();
    query = '0;
    mnt   = '0;
    probe = '0;
  endtask

  // Whether a write changes the answer to a search.
  /* verilator lint_off WIDTHTRUNC */
  function automatic bit write_changes(hem_ovf_query_t q, hem_mnt_ovf_t w);
    hem_ovf_result_t             old_result;
    hem_ovf_result_t             new_result;
    logic                        saved_valid;
    logic            [VRF_W-1:0] saved_vrf;
    logic            [KEY_W-1:0] saved_prefix;
    logic            [KEY_W-1:0] saved_mask;
    logic            [LEN_W-1:0] saved_len;
    logic            [ NH_W-1:0] saved_nh;
    old_result = expect_result(q);
    saved_valid = ref_valid[w.index];
    saved_vrf = ref_vrf[w.index];
    saved_prefix = ref_prefix[w.index];
    saved_mask = ref_mask[w.index];
    saved_len = ref_len[w.index];
    saved_nh = ref_nh[w.index];
    apply_write(w);
    new_result = expect_result(q);
    ref_valid[w.index] = saved_valid;
    ref_vrf[w.index] = saved_vrf;
    ref_prefix[w.index] = saved_prefix;
    ref_mask[w.index] = saved_mask;
    ref_len[w.index] = saved_len;
    ref_nh[w.index] = saved_nh;
    return old_result != new_result;
  endfunction
  /* verilator lint_on WIDTHTRUNC */

  // FRAMES
  // Cycle T of a frame is the bubble's accept cycle, so no search is made in
  // T+1. Writes and probes come only in T+1, as the sequencer sends them.
  task automatic run_frames(int cycles);
    hem_mnt_ovf_t   next_write;
    int             focus;
    hem_ovf_query_t q;
    for (int n = 0; n < cycles; n++) begin
      idle_inputs();
      case (n % CFG.frame_len)
        0: begin
          // Decide the bubble's write now, so that searches can aim at it.
          focus = int'($urandom_range(N - 1));
          next_write = make_write(focus, random_entry());
          if ($urandom_range(3) == 0) begin
            next_write.write = 1'b0;
          end
          for (int lane = 0; lane < 2; lane++) begin
            q = random_query();
            if (next_write.write && $urandom_range(1) == 0) begin
              if (next_write.entry.valid) begin
                q.vrf = next_write.entry.vrf;
                q.key = near_base();
                q.key = (next_write.entry.prefix & top_mask(int'(next_write.entry.len))) |
                    (q.key & ~top_mask(int'(next_write.entry.len)));
              end else if (ref_valid[focus]) begin
                q = key_from(focus);
              end
            end
            query[lane] = q;
            if (next_write.write && write_changes(q, next_write)) begin
              bubble_changes++;
            end
          end
        end
        1: begin
          mnt = next_write;
          if ($urandom_range(3) != 0) begin
            probe = random_probe(focus);
          end
        end
        2: begin
          // The same searches as in T, now behind the write.
          for (int lane = 0; lane < 2; lane++) begin
            query[lane] = ($urandom_range(3) != 0) ? last_query[lane] : random_query();
          end
        end
        default: begin
          for (int lane = 0; lane < 2; lane++) begin
            if ($urandom_range(9) != 0) begin
              query[lane] = random_query();
            end
          end
        end
      endcase
      if (n % CFG.frame_len == 0) begin
        last_query = query;
      end
      step();
    end
  endtask

  task automatic fill(int cycles);
    for (int n = 0; n < cycles; n++) begin
      idle_inputs();
      mnt = make_write(int'($urandom_range(N - 1)), random_entry());
      step();
    end
  endtask

  task automatic reset_table();
    idle_inputs();
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    for (int e = 0; e < N; e++) begin
      ref_valid[e] = 1'b0;
    end
    rst_n = 1'b1;
    checked_from = cycle;
  endtask

  // SEQUENCE
  int seed;
  int valid_entries;

  initial begin
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    for (int b = 0; b < BASES; b++) begin
      bases[b] = random_key();
    end
    for (int e = 0; e < N; e++) begin
      ref_valid[e] = 1'b0;
      ref_vrf[e] = '0;
      ref_prefix[e] = '0;
      ref_mask[e] = '0;
      ref_len[e] = '0;
      ref_nh[e] = '0;
    end
    for (int p = 0; p < PIPE; p++) begin
      expect_ring[p][0] = '0;
      expect_ring[p][1] = '0;
      expect_probe_ring[p] = '0;
    end
    last_query = '0;

    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    checked_from = 0;

    // A search in the first cycle after reset sees an empty table.
    query[0] = random_query();
    query[1] = random_query();
    step();

    fill(FILL_CYCLES);
    valid_entries = 0;
    for (int e = 0; e < N; e++) begin
      valid_entries += int'(ref_valid[e]);
    end
    check(valid_entries > N / 2, $sformatf("only %0d valid entries after fill", valid_entries));
    run_frames(RUN_CYCLES);

    // Reset in mid-traffic clears every entry.
    reset_table();
    query[0] = random_query();
    query[1] = random_query();
    step();
    run_frames(20 * CFG.frame_len);
    fill(FILL_CYCLES / 2);
    run_frames(RUN_CYCLES / 4);

    idle_inputs();
    repeat (OVF_CYCLES + 1) step();

    // Coverage of what was meant to happen.
    check(lookup_hits[0] > lookups / 20 && lookup_hits[1] > lookups / 20, $sformatf(
          "few hits: %0d and %0d of %0d lookups", lookup_hits[0], lookup_hits[1], lookups));
    check(probe_hits > 50 && probe_misses > 50, $sformatf(
          "probes: %0d hits and %0d misses", probe_hits, probe_misses));
    check(bubble_changes > 50, $sformatf(
          "only %0d searches changed by a bubble write", bubble_changes));

    $display("lookups %0d, hits %0d/%0d, probe hits %0d, misses %0d, bubble changes %0d", lookups,
             lookup_hits[0], lookup_hits[1], probe_hits, probe_misses, bubble_changes);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_ovf_table failed");
    end
    $finish;
  end

endmodule
