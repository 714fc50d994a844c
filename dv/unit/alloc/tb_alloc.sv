// Unit testbench of the node allocator.
module tb;
  import hem_pkg::*;

`ifdef TB_CFG_REDUCED
  localparam hem_cfg_t CFG = HEM_CFG_REDUCED;
`else
  localparam hem_cfg_t CFG = HEM_CFG_PROOF;
`endif
  localparam int P = CFG.partitions;
  localparam int C = NUM_CLASSES;
  localparam int DELAY = lookup_latency(CFG) + CFG.frame_len;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // DUT
  logic init_done;
  logic adm_valid = 1'b0;
  hem_adm_req_t adm = '0;
  logic adm_done;
  hem_adm_rsp_t adm_rsp;
  logic adm_release = 1'b0;
  logic pop_valid = 1'b0;
  logic [CLASS_W-1:0] pop_class = '0;
  logic pop_done;
  logic [PTR_W-1:0] pop_ptr;
  logic free_valid = 1'b0;
  hem_free_t free = '0;

  hem_alloc #(
      .CFG(CFG)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .init_done_o  (init_done),
      .adm_valid_i  (adm_valid),
      .adm_i        (adm),
      .adm_done_o   (adm_done),
      .adm_rsp_o    (adm_rsp),
      .adm_release_i(adm_release),
      .pop_valid_i  (pop_valid),
      .pop_class_i  (pop_class),
      .pop_done_o   (pop_done),
      .pop_ptr_o    (pop_ptr),
      .free_valid_i (free_valid),
      .free_i       (free)
  );

  // CHECK COUNTS
  int passed = 0;
  int failed = 0;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %0t: %s", $time, what);
    end
  endfunction

  // MODEL
  function automatic int deepest();
    int most;
    most = P;
    for (int c = 0; c < NUM_CLASSES; c++) if (depth_of(c) > most) most = depth_of(c);
    return most;
  endfunction

  localparam int CNT_W = $clog2(deepest() + 1);

  function automatic int depth_of(int c);
    if (c == CLASS_OVF) return CFG.ovf_entries;
    if (c < MAX_STAGES) return has_memory(CFG, FAM_V6, c) ? depth(CFG, FAM_V6, c) : 0;
    return has_memory(CFG, FAM_V4, c - MAX_STAGES) ? depth(CFG, FAM_V4, c - MAX_STAGES) : 0;
  endfunction

  function automatic int reserve_of(int c);
    return (c != CLASS_OVF && depth_of(c) != 0) ? 2 : 0;
  endfunction

  int cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // Cycle watchdog: a wait that never ends fails the run.
  localparam int WATCHDOG_CYCLES = 2_000_000;

  always @(posedge clk) begin
    if (cycle == WATCHDOG_CYCLES) begin
      $display("watchdog: no end after %0d cycles", WATCHDOG_CYCLES);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "tb_alloc watchdog");
    end
  end

  // word state per class: 0 free, 1 tree, 2 deferred
  int state[C][int];
  int owner[C][int];
  int freed_at[C][int];
  int model_free[C];  // on the free list or deferred and due
  int usage[P][C];
  int tree[C][$];  // words in the tree, per class

  // Pointers come back in pop order, two cycles after each pop.
  int pop_class_fifo[$];
  int pop_part_fifo[$];
  int active_part;

  always @(posedge clk) begin
    if (rst_n && pop_done) begin
      int c;
      int p;
      int w;
      c = pop_class_fifo.pop_front();
      p = pop_part_fifo.pop_front();
      w = int'(pop_ptr);
      check(w < depth_of(c), $sformatf("class %0d pointer %0d out of range", c, w));
      if (state[c].exists(w)) begin
        check(state[c][w] != 1, $sformatf("class %0d word %0d popped while in the tree", c, w));
      end
      if (freed_at[c].exists(w)) begin
        check(
            cycle - 2 >= freed_at[c][w] + DELAY, $sformatf(
            "class %0d word %0d reused %0d cycles after its free", c, w, cycle - 2 - freed_at[c][w]
            ));
      end
      state[c][w] = 1;
      owner[c][w] = p;
      usage[p][c]++;
      tree[c].push_back(w);
    end
  end

  // DRIVERS
  task automatic reset_all();
    rst_n = 1'b0;
    for (int c = 0; c < C; c++) begin
      state[c].delete();
      owner[c].delete();
      freed_at[c].delete();
      tree[c].delete();
      model_free[c] = depth_of(c);
    end
    for (int p = 0; p < P; p++) for (int c = 0; c < C; c++) usage[p][c] = 0;
    pop_class_fifo.delete();
    pop_part_fifo.delete();
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic admit(int p, int counts[C], output bit ok);
    @(negedge clk);
    adm_valid = 1'b1;
    adm.partition = PART_W'(p);
    for (int c = 0; c < C; c++) adm.count[c] = 3'(counts[c]);
    @(negedge clk);
    adm_valid = 1'b0;
    while (!adm_done) @(negedge clk);
    ok = adm_rsp.ok;
    if (ok) begin
      check(adm_rsp.status == ST_SUCCESS, "status of a taken admission");
      active_part = p;
    end else begin
      check(adm_rsp.status == ST_NO_SPACE, "status of a refused admission");
    end
  endtask

  task automatic release_admission();
    @(negedge clk);
    adm_release = 1'b1;
    @(negedge clk);
    adm_release = 1'b0;
  endtask

  task automatic pop_word(int c);
    @(negedge clk);
    pop_valid = 1'b1;
    pop_class = CLASS_W'(c);
    pop_class_fifo.push_back(c);
    pop_part_fifo.push_back(active_part);
    @(negedge clk);
    pop_valid = 1'b0;
  endtask

  task automatic wait_pops();
    while (pop_class_fifo.size() != 0) @(negedge clk);
  endtask

  task automatic free_word(int c, int w);
    @(negedge clk);
    free_valid = 1'b1;
    free.class_id = CLASS_W'(c);
    free.ptr = PTR_W'(w);
    free.partition = PART_W'(owner[c][w]);
    state[c][w] = 2;
    freed_at[c][w] = cycle;
    usage[owner[c][w]][c]--;
    @(negedge clk);
    free_valid = 1'b0;
  endtask

  task automatic free_random(int c);
    int i;
    int w;
    i = $urandom % tree[c].size();
    w = tree[c][i];
    tree[c].delete(i);
    free_word(c, w);
  endtask

  // Admit and pop n words of class c, seven at a time.
  task automatic take(int p, int c, int n);
    int counts[C];
    bit ok;
    while (n > 0) begin
      int chunk;
      chunk = n > 7 ? 7 : n;
      for (int k = 0; k < C; k++) counts[k] = 0;
      counts[c] = chunk;
      admit(p, counts, ok);
      check(ok, $sformatf("class %0d admits %0d words", c, chunk));
      for (int i = 0; i < chunk; i++) pop_word(c);
      wait_pops();
      release_admission();
      n -= chunk;
    end
  endtask

  function automatic void zero(output int counts[C]);
    for (int c = 0; c < C; c++) counts[c] = 0;
  endfunction

  // Words the partition holds in the tree or deferred, as the allocator counts.
  function automatic int dut_usage(int p, int c);
    if (dut.cache_valid_q && int'(dut.cache_part_q) == p) return int'(dut.cache_q[c]);
    return int'(dut.u_usage_ram.g_flops.mem[p][c*CNT_W+:CNT_W]);
  endfunction

  // Deferred words are released by now, so only tree words count.
  task automatic check_usage(string when);
    repeat (DELAY + 20) @(negedge clk);
    for (int p = 0; p < P; p++) begin
      for (int c = 0; c < C; c++) begin
        int expected;
        expected = 0;
        for (int w = 0; w < depth_of(c); w++) begin
          if (!owner[c].exists(w)) continue;
          if (owner[c][w] == p && state[c][w] == 1) expected++;
        end
        check(dut_usage(p, c) == expected, $sformatf(
              "%s: usage of partition %0d class %0d is %0d, expected %0d",
              when,
              p,
              c,
              dut_usage(
                  p, c
              ),
              expected
              ));
      end
    end
  endtask

  // Deferred words become free DELAY cycles after their handover.
  task automatic settle_model();
    repeat (DELAY + 20) @(negedge clk);
    for (int c = 0; c < C; c++) begin
      for (int w = 0; w < depth_of(c); w++) begin
        if (!state[c].exists(w)) continue;
        if (state[c][w] == 2) state[c][w] = 0;
      end
    end
  endtask

  function automatic int tree_count(int c);
    return tree[c].size();
  endfunction

  // TESTS
  task automatic test_init();
    int start;
    int counts[C];
    bit ok;
    $display("-- init fill");
    reset_all();
    start = cycle;
    check(!init_done, "init done low after reset");
    while (!init_done) @(negedge clk);
    $display("   init took %0d cycles", cycle - start);
    check(cycle - start <= deepest() + 4, "init takes one cycle per word of the deepest list");
    // every word but the reserve can be taken, each exactly once
    for (int c = 0; c < C; c++) begin
      int want;
      want = depth_of(c) - reserve_of(c);
      while (want > 0) begin
        int n;
        n = want > 7 ? 7 : want;
        zero(counts);
        counts[c] = n;
        admit(0, counts, ok);
        check(ok, $sformatf("class %0d admits %0d of its free words", c, n));
        for (int i = 0; i < n; i++) pop_word(c);
        wait_pops();
        release_admission();
        want -= n;
      end
      zero(counts);
      counts[c] = 1;
      if (depth_of(c) != 0) begin
        admit(1, counts, ok);
        check(!ok, $sformatf("class %0d refuses a word of its reserve", c));
        release_admission();
      end
      check(tree_count(c) == depth_of(c) - reserve_of(c), $sformatf(
            "class %0d gave %0d distinct words", c, tree_count(c)));
    end
    repeat (5) @(negedge clk);
    check(init_done, "init done held");
  endtask

  task automatic test_admission();
    int counts[C];
    bit ok;
    int c;
    int room;
    $display("-- admission and promises");
    reset_all();
    while (!init_done) @(negedge clk);
    c = class_of(FAM_V4, CFG.stages - 1);
    room = depth_of(c) - reserve_of(c);
    if (room > 10) begin
      take(0, c, room - 10);
      room = 10;
    end

    // a promise counts against a second admission
    zero(counts);
    counts[c] = 7;
    admit(0, counts, ok);
    check(ok, "first admission taken");
    zero(counts);
    counts[c] = room - 7 + 1;
    admit(0, counts, ok);
    check(!ok, "second admission beyond the promise refused");
    counts[c] = room - 7;
    admit(0, counts, ok);
    check(ok, "second admission within the rest taken");
    // pops consume promises and the release drops the rest
    pop_word(c);
    pop_word(c);
    wait_pops();
    release_admission();
    zero(counts);
    counts[c] = 7;
    admit(1, counts, ok);
    check(ok, "release returned the promised words");
    counts[c] = room - 2 - 7;
    admit(1, counts, ok);
    check(ok, "every word up to the reserve admitted");
    counts[c] = 1;
    admit(1, counts, ok);
    check(!ok, "no word beyond the reserve");
    for (int k = 0; k < room - 2; k++) pop_word(c);
    wait_pops();
    release_admission();

    // a refusal in one class refuses the whole request and changes nothing
    zero(counts);
    counts[class_of(FAM_V6, CFG.stages-1)] = 1;
    counts[CLASS_OVF] = 1;
    counts[c] = 1;
    admit(1, counts, ok);
    check(!ok, "refused when one class lacks room");
    counts[c] = 0;
    admit(1, counts, ok);
    check(ok, "other classes untouched by the refusal");
    pop_word(class_of(FAM_V6, CFG.stages - 1));
    pop_word(CLASS_OVF);
    wait_pops();
    release_admission();

    // a class without a memory has no words
    for (int k = 0; k < C; k++) begin
      if (depth_of(k) == 0) begin
        zero(counts);
        counts[k] = 1;
        admit(0, counts, ok);
        check(!ok, $sformatf("class %0d without a memory refused", k));
        release_admission();
        break;
      end
    end
    check_usage("after admissions");
  endtask

  task automatic test_deferred();
    int counts[C];
    bit ok;
    int c;
    int room;
    int w;
    int t0;
    int first_ok;
    $display("-- deferred free release time");
    reset_all();
    while (!init_done) @(negedge clk);
    c = CLASS_OVF;
    room = depth_of(c) - reserve_of(c);
    take(0, c, room);
    w = tree[c][0];
    void'(tree[c].pop_front());
    free_word(c, w);
    t0 = cycle - 1;
    first_ok = -1;
    zero(counts);
    counts[c] = 1;
    while (first_ok < 0 && cycle < t0 + 4 * DELAY) begin
      admit(0, counts, ok);
      if (ok) first_ok = cycle;
      else release_admission();
    end
    $display("   freed at %0d, admissible at %0d (delay %0d)", t0, first_ok, DELAY);
    check(first_ok >= t0 + DELAY, "word not free before the pipeline has drained");
    check(first_ok >= 0 && first_ok <= t0 + DELAY + 12, "word free soon after the drain");
    pop_word(c);
    wait_pops();
    check(tree[c][$] == w, "the released word is the one popped");
    release_admission();
    check_usage("after deferred free");
  endtask

  // Random admissions, pops and frees by both partitions, then a drain.
  task automatic test_random();
    int counts [C];
    bit ok;
    int classes[$];
    $display("-- random traffic");
    reset_all();
    while (!init_done) @(negedge clk);
    for (int c = 0; c < C; c++) if (depth_of(c) != 0) classes.push_back(c);
    for (int round = 0; round < 400; round++) begin
      int p;
      int popped;
      p = $urandom % P;
      zero(counts);
      foreach (classes[i]) if ($urandom % 3 == 0) counts[classes[i]] = $urandom % 4;
      admit(p, counts, ok);
      if (ok) begin
        foreach (classes[i]) begin
          int c;
          c = classes[i];
          popped = $urandom % (counts[c] + 1);
          for (int k = 0; k < popped; k++) pop_word(c);
        end
      end
      wait_pops();
      release_admission();
      // frees in bursts, some back to back
      foreach (classes[i]) begin
        int c;
        c = classes[i];
        if (tree[c].size() > 0 && $urandom % 2 == 0) free_random(c);
      end
      if ($urandom % 8 == 0) repeat ($urandom % DELAY) @(negedge clk);
    end
    check_usage("after random traffic");
    // free everything and take it all back
    foreach (classes[i]) begin
      int c;
      c = classes[i];
      while (tree[c].size() > 0) free_random(c);
    end
    settle_model();
    check_usage("after freeing every word");
    foreach (classes[i]) begin
      int c;
      int want;
      c = classes[i];
      for (int k = 0; k < depth_of(c); k++) state[c].delete(k);
      want = depth_of(c) - reserve_of(c);
      while (want > 0) begin
        int n;
        n = want > 7 ? 7 : want;
        zero(counts);
        counts[c] = n;
        admit(1, counts, ok);
        check(ok, $sformatf("class %0d words all back", c));
        for (int k = 0; k < n; k++) pop_word(c);
        wait_pops();
        release_admission();
        want -= n;
      end
      check(tree[c].size() == depth_of(c) - reserve_of(c), $sformatf("class %0d complete", c));
    end
  endtask

  initial begin
    active_part = 0;
    test_init();
    test_admission();
    test_deferred();
    test_random();
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_alloc failed");
    end
    $finish;
  end

endmodule
