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

  hem_level_stage #(
      .CFG  (CFG),
      .STAGE(STAGE)
  ) u_dut (
      .clk   (clk),
      .rst_n (rst_n),
      .pipe_i(pipe_i),
      .pipe_o(pipe_o),
      .mnt_i (mnt),
      .tap_o (tap)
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

  // Reference search: node_rank decides both candidate and child.
  function automatic hem_pipe_t model_stage(hem_pipe_t in);
    hem_pipe_t out;
    hem_node_t node;
    logic [COUNT_W:0] rank;
    out = in;
    if ((in.valid || in.probe) && in.root_valid && !in.error && 32'(in.root_stage) <= STAGE
        && has_memory(
            CFG, in.family, STAGE
        )) begin
      node = stored_view(in.family, model_mem[in.family][32'(in.ptr)]);
      rank = node_rank(node, in.key, in.code);
      if (rank > 0) begin
        out.cand_valid = 1'b1;
        out.cand = node.entries[rank-1].value;
      end
      out.ptr = node.children[rank];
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
    reads = (rec.valid || rec.probe) && rec.root_valid && !rec.error && 32'(rec.root_stage) <= STAGE;
    return rec;
  endfunction

  // STIMULUS AND CHECKS
  int unsigned cycle;

  initial begin
    hem_pipe_t rec;
    hem_node_t node;
    bit reads;
    int unsigned addr;

    passed = 0;
    failed = 0;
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
        mnt[f] = '{op: MNT_WRITE, addr: PTR_W'(addr), node: node};
        if (!model_mem[f].exists(addr)) written[f].push_back(addr);
        model_mem[f][addr] = node;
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
      mnt = '0;
      for (int unsigned f = 0; f < 2; f++) begin
        bit busy;
        busy = (rec.valid || rec.probe) && rec.root_valid && !rec.error && 32'(rec.root_stage) <= STAGE
            && rec.family == 1'(f);
        if (busy && rec.probe) begin
          expect_tap[f][cycle+TAP_DELAY] = '{
              valid: 1'b1,
              wave: rec.wave,
              ecc: ECC_CLEAN,
              ptr: rec.ptr,
              node: stored_view(1'(f), model_mem[f][32'(rec.ptr)])
          };
        end
        if (!has_memory(CFG, 1'(f), STAGE) || busy || $urandom_range(0, 5) != 0) continue;
        addr = written[f][$urandom_range(0, written[f].size()-1)];
        if ($urandom_range(0, 1) == 0) begin
          mnt[f] = '{op: MNT_READ, addr: PTR_W'(addr), node: hem_node_t'({$urandom, $urandom})};
          expect_tap[f][cycle+TAP_DELAY] = '{
              valid: 1'b1,
              wave: rec.wave,
              ecc: ECC_CLEAN,
              ptr: PTR_W'(addr),
              node: stored_view(1'(f), model_mem[f][addr])
          };
        end else begin
          node = random_node(1'(f));
          mnt[f] = '{op: MNT_WRITE, addr: PTR_W'(addr), node: node};
          model_mem[f][addr] = node;
        end
      end
    end
    @(negedge clk);
    pipe_i = '0;
    mnt = '0;
    repeat (LATENCY + 2) @(negedge clk);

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
          check(tap[f] === expect_tap[f][cycle], $sformatf("tap %0d cycle %0d", f, cycle));
          expect_tap[f].delete(cycle);
        end else begin
          check(tap[f].valid === 1'b0, $sformatf("tap %0d valid without a read, cycle %0d", f, cycle
                ));
        end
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
