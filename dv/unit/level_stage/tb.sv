// Unit testbench of one level stage against a behavioural node search.
module tb
  import hem_pkg::*;
#(
    parameter int unsigned STAGE = 6
);

  localparam hem_cfg_t CFG = HEM_CFG_REDUCED;
  localparam int unsigned LATENCY = STAGE_CYCLES;
  localparam int unsigned TAP_DELAY = 2;
  localparam int unsigned CYCLES = 6000;
  localparam int unsigned WATCHDOG = 20000;
  localparam int unsigned NODES = 48;  // node words written per family

  logic                clk;
  logic                rst_n;
  hem_pipe_t           pipe_i;
  hem_pipe_t           pipe_o;
  hem_mnt_node_t [1:0] mnt;
  hem_tap_node_t [1:0] tap;
  hem_ecc_event_t      ecc_event;

  hem_level_stage #(
      .CFG  (CFG),
      .STAGE(STAGE)
  ) u_dut (
      .clk   (clk),
      .rst_n (rst_n),
      .pipe_i(pipe_i),
      .pipe_o(pipe_o),
      .mnt_i      (mnt),
      .tap_o      (tap),
      .ecc_event_o(ecc_event)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // MODEL STATE
  int unsigned passed;
  int unsigned failed;
  hem_node_t model_mem[2][int unsigned];
  int unsigned written[2][$];

  // Expected outputs, indexed by the cycle they are due in.
  hem_pipe_t expect_pipe[int unsigned];
  hem_tap_node_t expect_tap[2][int unsigned];
  hem_ecc_event_t expect_event[int unsigned];

  // FLIP MODEL
  // Bits flipped in the stored word of each address, and the outcome that the
  // code must give for them. The word holds the data from bit 0 up and the
  // check bits of granule g at DATA_W + g * check_w(128), per the
  // microarchitecture's word format.
  typedef struct {
    hem_ecc_e ecc;
    int unsigned granule;
    logic [SECDED_SYND_W-1:0] syndrome;
  } outcome_t;

  outcome_t model_outcome[2][int unsigned];
  int unsigned flips_single;
  int unsigned flips_double;
  int unsigned sibling_steps;

  function automatic int unsigned data_width(logic family);
    int unsigned children;
    children = (STAGE == CFG.stages - 1) ? 0 : fanout(CFG, family);
    return COUNT_W + max_entries(CFG, family) * (key_width(CFG, family) + CODE_W + 2 * VALUE_W)
        + children * CFG.ptr_w;
  endfunction

  function automatic int unsigned word_width(logic family);
    int unsigned data_w;
    int unsigned granules;
    int unsigned last_w;
    data_w = data_width(family);
    granules = (data_w + 127) / 128;
    last_w = data_w - 128 * (granules - 1);
    return data_w + (granules - 1) * secded_check_w(128) + secded_check_w(last_w);
  endfunction

  // Granule and code position of one stored bit. Data bit i of a granule sits
  // at code position secded_data_pos(i), check bit k at 2^k, and the overall
  // parity bit at position 0 with its own syndrome bit.
  function automatic void locate(logic family, int unsigned bit_index, output int unsigned granule,
                                 output logic [SECDED_SYND_W-1:0] syndrome);
    int unsigned data_w;
    int unsigned granules;
    int unsigned check_w;
    int unsigned offset;
    data_w = data_width(family);
    granules = (data_w + 127) / 128;
    if (bit_index < data_w) begin
      granule  = bit_index / 128;
      syndrome = SECDED_SYND_W'(secded_data_pos(bit_index % 128));
    end else begin
      offset  = bit_index - data_w;
      granule = offset / secded_check_w(128);
      offset  = offset % secded_check_w(128);
      check_w = (granule == granules - 1) ? secded_check_w(data_w - 128 * granule)
          : secded_check_w(128);
      syndrome = (offset == check_w - 1) ? '0 : SECDED_SYND_W'(1 << offset);
    end
  endfunction

  function automatic outcome_t expected_outcome(logic family, int unsigned flipped[$]);
    outcome_t result;
    int unsigned granule;
    logic [SECDED_SYND_W-1:0] position;
    int unsigned count[int unsigned];
    logic [SECDED_SYND_W-1:0] parity_syndrome[int unsigned];
    result = '{ecc: ECC_CLEAN, granule: 0, syndrome: '0};
    foreach (flipped[i]) begin
      locate(family, flipped[i], granule, position);
      if (!count.exists(granule)) begin
        count[granule] = 0;
        parity_syndrome[granule] = '0;
      end
      count[granule]++;
      parity_syndrome[granule] ^= position;
    end
    foreach (count[g]) begin
      logic [SECDED_SYND_W-1:0] syndrome;
      syndrome = parity_syndrome[g];
      syndrome[SECDED_SYND_W-1] = count[g] % 2 == 1;
      if (count[g] >= 2 && result.ecc != ECC_UNCORRECTABLE) begin
        result = '{ecc: ECC_UNCORRECTABLE, granule: g, syndrome: syndrome};
      end else if (count[g] == 1 && result.ecc == ECC_CLEAN) begin
        result = '{ecc: ECC_CORRECTED, granule: g, syndrome: syndrome};
      end
    end
    return result;
  endfunction

  // Random flips: none, one bit, two bits in one granule, or one bit in each
  // of two granules.
  function automatic void random_flips(logic family, output int unsigned flipped[$]);
    int unsigned word_w;
    int unsigned first;
    int unsigned second;
    int unsigned pick;
    word_w = word_width(family);
    flipped.delete();
    pick = $urandom_range(0, 9);
    if (pick < 6) return;
    first = $urandom_range(0, word_w - 1);
    flipped.push_back(first);
    if (pick < 8) return;
    do begin
      second = (pick == 8 && first < data_width(family))
          ? 128 * (first / 128) + $urandom_range(0, 127) : $urandom_range(0, word_w - 1);
    end while (second == first || second >= word_w);
    flipped.push_back(second);
  endfunction

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %0t: %s", $time, what);
    end
  endfunction

  // The stored view of a node: fields this class does not keep read as zero.
  function automatic hem_node_t stored_view(logic family, hem_node_t node);
    hem_node_t   view;
    int unsigned entries;
    int unsigned children;
    int unsigned key_bits;
    view = '0;
    entries = max_entries(CFG, family);
    children = (STAGE == CFG.stages - 1) ? 0 : fanout(CFG, family);
    key_bits = key_width(CFG, family);
    view.count = node.count;
    for (int unsigned e = 0; e < entries; e++) begin
      view.entries[e] = node.entries[e];
      for (int unsigned b = key_bits; b < ADDR_W; b++) view.entries[e].addr[b] = 1'b0;
    end
    for (int unsigned c = 0; c < children; c++) begin
      for (int unsigned b = 0; b < CFG.ptr_w; b++) view.children[c][b] = node.children[c][b];
    end
    return view;
  endfunction

  function automatic logic [ADDR_W-1:0] random_addr(logic family);
    logic [ADDR_W-1:0] addr;
    addr = {$urandom, $urandom};
    if (family == FAM_V4) addr = ADDR_W'(addr[CFG.key_w4-1:0]);
    // A few base values make equal addresses, and so code ties, common.
    if ($urandom_range(0, 2) == 0) addr = ADDR_W'($urandom_range(0, 7)) << 20;
    return addr;
  endfunction

  // Random node with ascending {addr, code}, and garbage in unstored fields.
  function automatic hem_node_t random_node(logic family);
    hem_node_t node;
    logic [ADDR_W+CODE_W-1:0] keys[$];
    int unsigned count;
    int unsigned depth_next;
    node = '0;
    for (int unsigned e = 0; e < MAX_ENTRIES; e++) begin
      node.entries[e] = ENTRY_W'({$urandom, $urandom, $urandom, $urandom});
    end
    for (int unsigned c = 0; c < MAX_CHILDREN; c++) node.children[c] = PTR_W'($urandom);
    count = $urandom_range(0, 9) == 0 ? 0 : $urandom_range(1, max_entries(CFG, family));
    while (keys.size() < count) begin
      logic [ADDR_W+CODE_W-1:0] k;
      k = {random_addr(family), CODE_W'($urandom)};
      if (!(k inside {keys})) keys.push_back(k);
    end
    keys.sort();
    node.count = COUNT_W'(count);
    for (int unsigned e = 0; e < count; e++) begin
      {node.entries[e].addr, node.entries[e].code} = keys[e];
    end
    if (STAGE < CFG.stages - 1) begin
      depth_next = depth(CFG, family, STAGE + 1);
      for (int unsigned c = 0; c < fanout(CFG, family); c++) begin
        node.children[c] = PTR_W'($urandom_range(0, depth_next - 1));
      end
    end
    return node;
  endfunction

  // Whether the stage reads for a record. A sibling probe reads no leaf when
  // its root is that leaf.
  function automatic bit model_reads(hem_pipe_t in);
    if (in.probe && in.sibling && STAGE == CFG.stages - 1 && 32'(in.root_stage) == STAGE) begin
      return 1'b0;
    end
    return (in.valid || in.probe) && in.root_valid && !in.error && 32'(in.root_stage) <= STAGE;
  endfunction

  // Reference search: node_rank decides both candidate and child. Above the
  // leaves a sibling probe goes on to the child next to the ranked one, to
  // its right unless the ranked child is the last, and stops at an empty node.
  function automatic hem_pipe_t model_stage(hem_pipe_t in);
    hem_pipe_t out;
    hem_node_t node;
    logic [COUNT_W:0] rank;
    bit sibling;
    out = in;
    sibling = in.probe && in.sibling && STAGE == CFG.stages - 2;
    if (model_reads(in) && has_memory(CFG, in.family, STAGE)) begin
      if (model_outcome[in.family][32'(in.ptr)].ecc == ECC_UNCORRECTABLE) begin
        out.error = 1'b1;
        return out;
      end
      node = stored_view(in.family, model_mem[in.family][32'(in.ptr)]);
      if (sibling && node.count == 0) begin
        out.error = 1'b1;
        return out;
      end
      rank = node_rank(node, in.key, in.code);
      if (rank > 0) begin
        out.cand_valid = 1'b1;
        out.cand = node.entries[rank-1].value;
      end
      out.ptr = node.children[rank];
      if (sibling) begin
        out.ptr = rank < (COUNT_W + 1)'(node.count) ? node.children[rank+1] : node.children[rank-1];
      end
    end
    return out;
  endfunction

  function automatic hem_pipe_t random_record(output bit reads);
    hem_pipe_t   rec;
    hem_node_t   node;
    int unsigned pick;
    rec = $bits(hem_pipe_t)'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
    pick = $urandom_range(0, 9);
    rec.valid = pick < 5;
    rec.probe = pick inside {[5 : 7]};
    rec.family = ($urandom_range(0, 1) == 1);
    if (!has_memory(CFG, rec.family, STAGE)) rec.family = ~rec.family;
    rec.root_valid = $urandom_range(0, 7) != 0;
    rec.error = $urandom_range(0, 15) == 0;
    rec.root_stage = STAGE_W'($urandom_range(0, 3) == 0 ? $urandom_range(0, 7) : STAGE);
    rec.ptr = PTR_W'(written[rec.family][$urandom_range(0, written[rec.family].size()-1)]);
    node = stored_view(rec.family, model_mem[rec.family][32'(rec.ptr)]);
    rec.key = random_addr(rec.family);
    if (node.count != 0 && $urandom_range(0, 1) == 1) begin
      rec.key = node.entries[$urandom_range(0, node.count-1)].addr;
      if ($urandom_range(0, 2) == 0) rec.key = rec.key - 1;
    end
    if (rec.family == FAM_V4) rec.key = ADDR_W'(rec.key[CFG.key_w4-1:0]);
    rec.code = rec.valid ? '1 : CODE_W'($urandom);
    // Lookups carry a random sibling flag, which must not matter.
    rec.sibling = $urandom_range(0, 1) == 1;
    reads = model_reads(rec);
    return rec;
  endfunction

  // FLIP INJECTION
  // The RAM write data is forced to the encoded word with the chosen bits
  // flipped for the one write cycle.
  task automatic write_node(logic family, int unsigned addr, hem_node_t node);
    int unsigned flipped[$];
    mnt[family] = '{op: MNT_WRITE, addr: PTR_W'(addr), node: node};
    random_flips(family, flipped);
    model_mem[family][addr] = node;
    model_outcome[family][addr] = expected_outcome(family, flipped);
    if (flipped.size() == 1) flips_single++;
    if (flipped.size() == 2) flips_double++;
    if (flipped.size() != 0) begin
      #1;
      if (family == FAM_V4) g_force[0].g_mem.flip(flipped);
      else g_force[1].g_mem.flip(flipped);
      fork
        begin
          @(posedge clk);
          #1;
          if (family == FAM_V4) g_force[0].g_mem.unflip();
          else g_force[1].g_mem.unflip();
        end
      join_none
    end
  endtask

  for (genvar f = 0; f < 2; f++) begin : g_force
    if (has_memory(CFG, 1'(f), STAGE)) begin : g_mem
      localparam int unsigned WORD_W = word_width(1'(f));
      logic [WORD_W-1:0] word;
      task automatic flip(int unsigned flipped[$]);
        word = u_dut.g_family[f].g_mem.u_mem.u_ram.wdata_i;
        foreach (flipped[i]) word[flipped[i]] = ~word[flipped[i]];
        force u_dut.g_family[f].g_mem.u_mem.u_ram.wdata_i = word;
      endtask
      task automatic unflip();
        release u_dut.g_family[f].g_mem.u_mem.u_ram.wdata_i;
      endtask
    end else begin : g_mem
      task automatic flip(int unsigned flipped[$]);
      endtask
      task automatic unflip();
      endtask
    end
  end

  initial begin
    assert (u_dut.g_family[1].g_mem.u_mem.WORD_W == word_width(FAM_V6))
    else $fatal(1, "stored word of %0d bits, the format gives %0d",
                u_dut.g_family[1].g_mem.u_mem.WORD_W, word_width(FAM_V6));
  end

  // STIMULUS AND CHECKS
  int unsigned cycle;

  initial begin
    hem_pipe_t rec;
    hem_node_t node;
    bit reads;
    int unsigned addr;

    passed = 0;
    failed = 0;
    sibling_steps = 0;
    pipe_i = '0;
    mnt = '0;
    rst_n = 1'b0;
    cycle = 0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    // Load both families' memories through the maintenance port.
    for (int unsigned f = 0; f < 2; f++) begin
      if (!has_memory(CFG, 1'(f), STAGE)) continue;
      for (int unsigned n = 0; n < NODES; n++) begin
        @(negedge clk);
        addr = (n < 4) ? n : $urandom_range(0, depth(CFG, 1'(f), STAGE) - 1);
        node = random_node(1'(f));
        mnt = '0;
        if (!model_mem[f].exists(addr)) written[f].push_back(addr);
        write_node(1'(f), addr, node);
      end
    end
    @(negedge clk);
    mnt = '0;
    repeat (4) @(negedge clk);

    // Random records, with maintenance reads and writes in free cycles.
    for (int unsigned n = 0; n < CYCLES; n++) begin
      @(negedge clk);
      // A bubble carries random fields and must pass unchanged.
      rec = random_record(reads);
      if ($urandom_range(0, 4) == 0) begin
        rec = $bits(hem_pipe_t)'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
        rec.valid = 1'b0;
        rec.probe = 1'b0;
      end
      pipe_i = rec;
      expect_pipe[cycle+LATENCY] = model_stage(rec);
      if (rec.probe && rec.sibling && rec.root_valid && !rec.error && (STAGE == CFG.stages - 2 ?
          32'(rec.root_stage) <= STAGE : 32'(rec.root_stage) == STAGE)) begin
        sibling_steps++;
      end
      mnt = '0;
      for (int unsigned f = 0; f < 2; f++) begin
        bit busy;
        busy = model_reads(rec) && rec.family == 1'(f);
        if (busy && rec.probe) begin
          expect_tap[f][cycle+TAP_DELAY] = '{
              valid: 1'b1,
              wave: rec.wave,
              ecc: model_outcome[f][32'(rec.ptr)].ecc,
              ptr: rec.ptr,
              node: stored_view(1'(f), model_mem[f][32'(rec.ptr)])
          };
        end
        if (busy && rec.valid && model_outcome[f][32'(rec.ptr)].ecc != ECC_CLEAN) begin
          expect_event[cycle+TAP_DELAY] = '{
              valid: 1'b1,
              ecc: model_outcome[f][32'(rec.ptr)].ecc,
              source: CLASS_W'(class_of(1'(f), STAGE)),
              word: rec.ptr,
              granule: SECDED_GRANULE_IDX_W'(model_outcome[f][32'(rec.ptr)].granule),
              syndrome: model_outcome[f][32'(rec.ptr)].syndrome
          };
        end
        if (!has_memory(CFG, 1'(f), STAGE) || busy || $urandom_range(0, 5) != 0) continue;
        addr = written[f][$urandom_range(0, written[f].size()-1)];
        if ($urandom_range(0, 1) == 0) begin
          mnt[f] = '{op: MNT_READ, addr: PTR_W'(addr), node: hem_node_t'({$urandom, $urandom})};
          expect_tap[f][cycle+TAP_DELAY] = '{
              valid: 1'b1,
              wave: rec.wave,
              ecc: model_outcome[f][addr].ecc,
              ptr: PTR_W'(addr),
              node: stored_view(1'(f), model_mem[f][addr])
          };
        end else begin
          node = random_node(1'(f));
          write_node(1'(f), addr, node);
        end
      end
    end
    @(negedge clk);
    pipe_i = '0;
    mnt = '0;
    repeat (LATENCY + 2) @(negedge clk);

    check(flips_single > 20 && flips_double > 20, $sformatf(
          "too few flips: %0d single, %0d double", flips_single, flips_double));
    if (STAGE + 2 >= CFG.stages) begin
      check(sibling_steps > 100, $sformatf("too few sibling probes: %0d", sibling_steps));
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "level_stage: %0d checks failed", failed);
    $finish;
  end

  // Compare in the middle of each cycle, after the outputs have settled.
  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;
      #2;
      if (expect_pipe.exists(cycle)) begin
        check(pipe_o === expect_pipe[cycle], $sformatf(
              "pipe_o cycle %0d: got %p expected %p", cycle, pipe_o, expect_pipe[cycle]));
        expect_pipe.delete(cycle);
      end
      for (int unsigned f = 0; f < 2; f++) begin
        if (expect_tap[f].exists(cycle)) begin
          // The node of an uncorrectable word is not defined.
          if (expect_tap[f][cycle].ecc == ECC_UNCORRECTABLE) begin
            check(tap[f].valid === 1'b1 && tap[f].ecc === ECC_UNCORRECTABLE
                  && tap[f].ptr === expect_tap[f][cycle].ptr
                  && tap[f].wave === expect_tap[f][cycle].wave,
                  $sformatf("tap %0d cycle %0d: uncorrectable word", f, cycle));
          end else begin
            // The message is only formatted on a mismatch, as a node is wide.
            check(tap[f] === expect_tap[f][cycle], tap[f] === expect_tap[f][cycle] ? "" : $sformatf(
                  "tap %0d cycle %0d: got %p expected %p", f, cycle, tap[f], expect_tap[f][cycle]));
          end
          expect_tap[f].delete(cycle);
        end else begin
          check(tap[f].valid === 1'b0, $sformatf("tap %0d valid without a read, cycle %0d", f, cycle
                ));
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      #2;
      if (expect_event.exists(cycle)) begin
        check(ecc_event === expect_event[cycle], $sformatf(
              "event cycle %0d: got %p expected %p", cycle, ecc_event, expect_event[cycle]));
        expect_event.delete(cycle);
      end else begin
        check(ecc_event.valid === 1'b0, $sformatf("event without an error, cycle %0d", cycle));
      end
    end
  end

  // WATCHDOG
  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "level_stage: watchdog expired");
  end

endmodule
