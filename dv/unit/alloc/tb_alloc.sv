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
  logic free_ready;
  hem_free_t free = '0;
  logic [PART_W-1:0] acct_partition = '0;
  logic [CLASS_W-1:0] acct_class = '0;
  logic acct_write_valid = 1'b0;
  logic acct_write_cap = 1'b0;
  logic [ALLOC_WORD_W-1:0] acct_write_value = '0;
  logic acct_write_done;
  logic acct_write_refused;
  logic [ALLOC_WORD_W-1:0] acct_reservation;
  logic [ALLOC_WORD_W-1:0] acct_cap;
  logic [ALLOC_WORD_W-1:0] acct_used;
  logic [ALLOC_WORD_W-1:0] class_free;
  logic [ALLOC_WORD_W-1:0] class_deferred;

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
      .free_ready_o (free_ready),
      .free_i       (free),
      .acct_partition_i(acct_partition),
      .acct_class_i(acct_class),
      .acct_write_valid_i(acct_write_valid),
      .acct_write_cap_i(acct_write_cap),
      .acct_write_value_i(acct_write_value),
      .acct_write_done_o(acct_write_done),
      .acct_write_refused_o(acct_write_refused),
      .acct_reservation_o(acct_reservation),
      .acct_cap_o(acct_cap),
      .acct_used_o(acct_used),
      .class_free_o(class_free),
      .class_deferred_o(class_deferred)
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
  typedef int int_array_t[C];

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

  hem_status_e last_status;
  int last_answer;  // cycle of the last admission answer

  task automatic admit_shadow(int p, int counts[C], int shadows[C], output bit ok);
    @(negedge clk);
    adm_valid = 1'b1;
    adm.partition = PART_W'(p);
    for (int c = 0; c < C; c++) adm.count[c] = 3'(counts[c]);
    for (int c = 0; c < C; c++) adm.shadow[c] = 3'(shadows[c]);
    @(negedge clk);
    adm_valid = 1'b0;
    while (!adm_done) @(negedge clk);
    ok = adm_rsp.ok;
    last_status = adm_rsp.status;
    last_answer = cycle;
    if (ok) begin
      check(adm_rsp.status == ST_SUCCESS, "status of a taken admission");
      active_part = p;
    end else begin
      check(adm_rsp.status inside {ST_NO_SPACE, ST_CAP_EXCEEDED}, "status of a refused admission");
    end
  endtask

  task automatic admit(int p, int counts[C], output bit ok);
    int shadows[C];
    for (int c = 0; c < C; c++) shadows[c] = 0;
    admit_shadow(p, counts, shadows, ok);
    if (!ok) check(last_status == ST_NO_SPACE, "refused for space");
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

  // The word is handed over in the first cycle with free ready.
  int free_waits = 0;

  task automatic free_word(int c, int w);
    @(negedge clk);
    free_valid = 1'b1;
    free.class_id = CLASS_W'(c);
    free.ptr = PTR_W'(w);
    free.partition = PART_W'(owner[c][w]);
    while (!free_ready) begin
      free_waits++;
      @(negedge clk);
    end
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
    return int'(dut.u_accounts.used_q[p][c]);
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
    // The word is still in deferred free, so the admission waits for it.
    while (first_ok < 0 && cycle < t0 + 4 * DELAY) begin
      admit(0, counts, ok);
      check(ok, "admission waits for a word in deferred free");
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

  // Cycle in which the free list of the class in acct_class last grew.
  // CLASS_FREE shows the list count through a register, one cycle later.
  localparam int SHOW_LAG = 1;

  int free_rise = -1;
  logic [ALLOC_WORD_W-1:0] free_seen = '0;

  always @(negedge clk) begin
    if (rst_n && class_free == free_seen + 1'b1) free_rise = cycle - SHOW_LAG;
    free_seen <= class_free;
  end

  // Every freed word is counted on its free list a fixed time after its
  // handover, DELAY cycles plus the release register and the list count.
  localparam int RETURN_LAG = 2;

  task automatic test_release_time();
    int c;
    int w;
    $display("-- deferred free return cycle");
    reset_all();
    while (!init_done) @(negedge clk);
    c = CLASS_OVF;
    acct_class = CLASS_W'(c);
    take(0, c, 4);
    settle_model();
    for (int n = 0; n < 4; n++) begin
      int start;
      w = tree[c].pop_front();
      free_rise = -1;
      free_word(c, w);
      start = freed_at[c][w];
      while (free_rise < 0 && cycle < start + DELAY + 50) @(negedge clk);
      $display("   word %0d handed over at %0d, counted free at %0d", w, start, free_rise);
      check(free_rise == start + DELAY + RETURN_LAG, $sformatf(
            "word %0d counted free %0d cycles after its handover, expected %0d", w,
            free_rise - start, DELAY + RETURN_LAG));
      repeat (n) @(negedge clk);
    end
    settle_model();
    check_usage("after the return cycle test");
  endtask

  // A waiting admission tries again once a word returns, also when the word
  // returns while a try is being judged. The answer then comes within the
  // three judge stages of the try under way and one admission of at most six
  // cycles.
  localparam int RETRY_ANSWER = 3 + 6;

  task automatic test_wait_retry();
    int counts[C];
    bit ok;
    int c;
    int w;
    int worst;
    $display("-- waiting admission and a returning word");
    c = CLASS_OVF;
    worst = 0;
    for (int offset = 0; offset < 12; offset++) begin
      int start;
      reset_all();
      while (!init_done) @(negedge clk);
      acct_class = CLASS_W'(c);
      take(0, c, depth_of(c) - reserve_of(c));
      w = tree[c].pop_front();
      free_rise = -1;
      free_word(c, w);
      start = freed_at[c][w];
      while (cycle < start + DELAY + RETURN_LAG - 14 + offset) @(negedge clk);
      zero(counts);
      counts[c] = 1;
      admit(0, counts, ok);
      check(ok, "admission waits for the returning word");
      $display("   admission from %0d: word counted free at %0d, answer at %0d",
               start + DELAY + RETURN_LAG - 14 + offset, free_rise, last_answer);
      check(free_rise > 0 && last_answer - free_rise <= RETRY_ANSWER, $sformatf(
            "answer %0d cycles after the word returned, at most %0d expected",
            last_answer - free_rise, RETRY_ANSWER));
      if (last_answer - free_rise > worst) worst = last_answer - free_rise;
      release_admission();
    end
    $display("   latest answer %0d cycles after the return", worst);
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


  // ACCOUNT REGISTER ACCESS
  // The allocator registers the select and then the selected entry, so the
  // entry is read two cycles after the select changes.
  localparam int READ_CYCLES = 2;

  task automatic select_entry(int p, int c);
    acct_partition = PART_W'(p);
    acct_class = CLASS_W'(c);
    repeat (READ_CYCLES) @(posedge clk);
    #1;
  endtask

  // The register file sets the select ahead of a reservation or cap write
  // and holds it until the answer.
  task automatic account_write(int p, int c, bit cap, int value, output bit refused);
    @(negedge clk);
    select_entry(p, c);
    @(negedge clk);
    acct_write_cap = cap;
    acct_write_value = ALLOC_WORD_W'(value);
    acct_write_valid = 1'b1;
    while (!acct_write_done) @(negedge clk);
    refused = acct_write_refused;
    @(posedge clk);
    #1;
    acct_write_valid = 1'b0;
  endtask

  task automatic account_read(int p, int c, output int reservation, output int cap,
                              output int used);
    @(negedge clk);
    select_entry(p, c);
    reservation = int'(acct_reservation);
    cap = int'(acct_cap);
    used = int'(acct_used);
  endtask

  function automatic int deferred_words(int c);
    int n;
    n = 0;
    for (int w = 0; w < depth_of(c); w++) begin
      if (state[c].exists(w)) n += int'(state[c][w] == 2);
    end
    return n;
  endfunction

  // Shadow words reach the reserve and nothing else does. A shortfall that
  // only deferred free covers makes the admission wait.
  task automatic test_shadow();
    int counts[C];
    int shadows[C];
    bit ok;
    int c;
    int t0;
    $display("-- shadow words and the reserve");
    reset_all();
    while (!init_done) @(negedge clk);
    c = class_of(FAM_V4, CFG.stages - 1);
    take(0, c, depth_of(c) - reserve_of(c));

    zero(counts);
    zero(shadows);
    counts[c] = 1;
    admit_shadow(0, counts, shadows, ok);
    check(!ok && last_status == ST_NO_SPACE, "a plain word never reaches the reserve");
    shadows[c] = 1;
    admit_shadow(0, counts, shadows, ok);
    check(ok, "a shadow word takes a reserve word");
    pop_word(c);
    wait_pops();
    release_admission();

    counts[c] = 2;
    shadows[c] = 2;
    admit_shadow(0, counts, shadows, ok);
    check(!ok && last_status == ST_NO_SPACE, "two shadow words do not fit the one reserve word left");
    counts[c] = 1;
    shadows[c] = 1;
    admit_shadow(0, counts, shadows, ok);
    check(ok, "the last reserve word goes to a shadow word");
    pop_word(c);
    wait_pops();
    release_admission();

    // The unlinked words go to deferred free and refill the reserve first.
    free_random(c);
    t0 = cycle;
    free_random(c);
    counts[c] = 1;
    shadows[c] = 0;
    admit_shadow(0, counts, shadows, ok);
    check(!ok && last_status == ST_NO_SPACE, "returning words refill the reserve before the room");
    shadows[c] = 1;
    admit_shadow(0, counts, shadows, ok);
    check(ok, "a shadow word waits for the reserve in deferred free");
    check(last_answer >= t0 + DELAY, $sformatf(
          "shadow admission answered %0d cycles after the frees, before the drain", last_answer - t0));
    check(last_answer <= t0 + DELAY + 40, "shadow admission answered soon after the drain");
    pop_word(c);
    wait_pops();
    release_admission();
    select_entry(int'(acct_partition), c);
    check(class_free == ALLOC_WORD_W'(1), $sformatf("class free %0d, expected 1", class_free));

    // A class with only shadow words is never refused for its cap.
    begin
      bit refused;
      account_write(0, c, 1'b1, 0, refused);
      check(!refused, "cap of zero taken with no reservation");
    end
    counts[c] = 1;
    shadows[c] = 1;
    admit_shadow(0, counts, shadows, ok);
    check(ok, "a shadow word is not charged against the cap");
    release_admission();
    check_usage("after shadow words");
  endtask

  // Reservations and caps per partition and class, and the refusal rule of
  // their registers.
  task automatic test_accounts();
    int counts[C];
    bit ok;
    bit refused;
    int c;
    int room;
    int reservation;
    int cap;
    int used;
    $display("-- reservations and caps");
    reset_all();
    while (!init_done) @(negedge clk);
    for (int p = 0; p < P; p++) begin
      for (int k = 0; k < C; k++) begin
        account_read(p, k, reservation, cap, used);
        check(reservation == 0 && cap == depth_of(k) && used == 0, $sformatf(
              "reset account of partition %0d class %0d: %0d %0d %0d", p, k, reservation, cap,
              used));
      end
    end
    check(dut.acct_write_refused_o == 1'b0, "status clear after reset");

    c = class_of(FAM_V4, CFG.stages - 1);
    room = depth_of(c) - reserve_of(c);

    // Cap
    account_write(0, c, 1'b1, 3, refused);
    check(!refused, "cap write taken");
    account_read(0, c, reservation, cap, used);
    check(cap == 3, "cap reads back");
    zero(counts);
    counts[c] = 3;
    admit(0, counts, ok);
    check(ok, "admission up to the cap");
    for (int k = 0; k < 3; k++) pop_word(c);
    wait_pops();
    release_admission();
    counts[c] = 1;
    admit_shadow(0, counts, counts_zero(), ok);
    check(!ok && last_status == ST_CAP_EXCEEDED, "admission beyond the cap refused");
    account_read(0, c, reservation, cap, used);
    check(used == 3, $sformatf("used %0d after three words", used));

    // Reservation of the second partition
    account_write(1, c, 1'b0, room - 3, refused);
    check(!refused, "reservation that fits beside the used words taken");
    account_write(1, c, 1'b0, room - 2, refused);
    check(refused && dut.acct_write_refused_o, "reservation over the free words refused");
    account_read(1, c, reservation, cap, used);
    check(reservation == room - 3, "refused reservation left the old value");
    account_write(1, c, 1'b1, room - 4, refused);
    check(refused, "cap below the reservation refused");
    account_write(0, c, 1'b1, depth_of(c) + 100, refused);
    check(!refused, "cap above the class depth taken");
    account_read(0, c, reservation, cap, used);
    check(cap == depth_of(c), $sformatf("cap kept as the class depth, read %0d", cap));
    account_write(0, c, 1'b0, depth_of(c) + 1, refused);
    check(refused, "reservation above the cap and the depth refused");
    account_write(0, c, 1'b0, 4, refused);
    check(refused, "reservation beyond the words left refused");
    account_write(0, 31 - 0, 1'b0, 0, refused);
    check(refused, "write to a class outside the table refused");

    // The common pool is empty, so partition 0 gets nothing more, and
    // partition 1 gets exactly its reservation.
    counts[c] = 1;
    admit(0, counts, ok);
    check(!ok, "no common pool word beyond the reservations");
    for (int k = 0; k < room - 3; k++) begin
      admit(1, counts, ok);
      check(ok, $sformatf("reserved word %0d of partition 1", k));
      pop_word(c);
      wait_pops();
      release_admission();
    end
    admit(1, counts, ok);
    check(!ok, "nothing beyond the reservation and the pool");

    // Freed words return to their partition.
    while (tree[c].size() > 0) free_random(c);
    settle_model();
    check_usage("after freeing the class");
    account_read(0, c, reservation, cap, used);
    check(used == 0, "partition 0 credited");
    check(int'(dut.class_free_o) == depth_of(c) || acct_class != CLASS_W'(c),
          "class free back to the depth");
    account_write(1, c, 1'b0, 0, refused);
    check(!refused, "reservation cleared");

    // Overflow class, which has no maintenance reserve
    c = CLASS_OVF;
    account_write(0, c, 1'b1, depth_of(c) + 1, refused);
    check(!refused, "overflow cap above the table size taken");
    account_read(0, c, reservation, cap, used);
    check(cap == depth_of(c), $sformatf("overflow cap kept as the table size, read %0d", cap));
    account_write(0, c, 1'b0, depth_of(c) + 1, refused);
    check(refused, "overflow reservation above the table size refused");
    account_write(0, c, 1'b0, depth_of(c), refused);
    check(!refused, "overflow reservation of the whole table taken");
    account_read(0, c, reservation, cap, used);
    check(reservation == depth_of(c) && used == 0, $sformatf(
          "overflow reservation reads back %0d, used %0d", reservation, used));
    account_write(1, c, 1'b0, 1, refused);
    check(refused, "overflow reservation beyond the words left refused");
    account_write(0, c, 1'b1, depth_of(c) - 1, refused);
    check(refused, "overflow cap below the reservation refused");
    account_write(0, c, 1'b0, 0, refused);
    check(!refused, "overflow reservation cleared");
    account_write(0, c, 1'b1, 1, refused);
    check(!refused, "overflow cap of one word taken");
    account_read(0, c, reservation, cap, used);
    check(reservation == 0 && cap == 1, $sformatf("overflow cap reads back %0d", cap));
  endtask

  function automatic int_array_t counts_zero();
    int_array_t z;
    for (int c = 0; c < C; c++) z[c] = 0;
    return z;
  endfunction

  // Frees back to back fill the deferred queue, and none is lost.
  task automatic test_backpressure();
    int classes[$];
    int freed;
    $display("-- deferred free backpressure");
    reset_all();
    while (!init_done) @(negedge clk);
    free_waits = 0;
    freed = 0;
    for (int k = 0; k < C; k++) begin
      if (depth_of(k) != 0) classes.push_back(k);
    end
    foreach (classes[i]) begin
      int k;
      int n;
      k = classes[i];
      n = depth_of(k) - reserve_of(k);
      take(0, k, n > 48 ? 48 : n);
    end

    // One word offered in every cycle, held while ready is low.
    @(negedge clk);
    foreach (classes[i]) begin
      int k;
      k = classes[i];
      while (tree[k].size() > 0) begin
        int w;
        w = tree[k].pop_front();
        free_valid = 1'b1;
        free.class_id = CLASS_W'(k);
        free.ptr = PTR_W'(w);
        free.partition = PART_W'(owner[k][w]);
        while (!free_ready) begin
          free_waits++;
          @(negedge clk);
        end
        state[k][w] = 2;
        freed_at[k][w] = cycle;
        usage[owner[k][w]][k]--;
        freed++;
        @(negedge clk);
      end
    end
    free_valid = 1'b0;
    // The proof size has too few words to fill the queue.
    if (freed > 32 + DELAY) begin
      check(free_waits > 0, "the deferred queue pushed back");
    end
    $display("   %0d words freed back to back, %0d cycles without ready", freed, free_waits);
    begin
      int total;
      total = 0;
      foreach (classes[i]) begin
        select_entry(int'(acct_partition), classes[i]);
        check(int'(class_deferred) <= deferred_words(classes[i]), $sformatf(
              "class %0d deferred %0d of %0d", classes[i], class_deferred,
              deferred_words(classes[i])));
        total += int'(class_deferred);
      end
      check(total != 0, "words still in deferred free right after the burst");
    end
    settle_model();
    repeat (2 * 48 * 2) @(negedge clk);
    foreach (classes[i]) begin
      select_entry(int'(acct_partition), classes[i]);
      check(int'(class_free) == depth_of(classes[i]) && class_deferred == '0, $sformatf(
            "class %0d back to %0d free words, %0d deferred", classes[i], class_free,
            class_deferred));
    end
    check_usage("after backpressure");
  endtask

  // The leaf class is filled to its reserve, as at the first refusal of a
  // full table, and then gives words only to the shadow words of borrows
  // and merges, whose old words come back through deferred free while the
  // next command is admitted. Every word is accounted for after every
  // command, then the class is drained and taken again whole.
  task automatic test_reserve_churn();
    int counts[C];
    int shadows[C];
    int c;
    int borrows;
    int merges;
    int inserts;
    $display("-- borrows and merges on the reserve");
    reset_all();
    while (!init_done) @(negedge clk);
    c = class_of(FAM_V4, CFG.stages - 1);
    take(0, c, depth_of(c) - reserve_of(c));
    acct_class = CLASS_W'(c);
    borrows = 0;
    merges = 0;
    inserts = 0;

    for (int round = 0; round < 300; round++) begin
      int held;
      int words;
      int unlinked;
      bit shadow;
      bit expected;
      bit ok;
      int pick;
      held = tree[c].size();
      pick = $urandom % 8;

      // Command shape
      if (held < 4 || pick == 0) begin
        words = 1;
        unlinked = 0;
        shadow = 1'b0;
      end else if (pick < 5) begin
        words = 2;
        unlinked = 2;
        shadow = 1'b1;
      end else begin
        words = 1;
        unlinked = 2;
        shadow = 1'b1;
      end

      // Admission against the words not in the tree
      zero(counts);
      zero(shadows);
      counts[c] = words;
      shadows[c] = shadow ? words : 0;
      expected = shadow ? depth_of(c) - held >= words
          : depth_of(c) - held - reserve_of(c) >= words;
      admit_shadow(0, counts, shadows, ok);
      check(ok == expected, $sformatf(
            "round %0d: %0d %s words with %0d in the tree %s", round, words,
            shadow ? "shadow" : "plain", held, ok ? "admitted" : "refused"));
      if (ok) begin
        for (int k = 0; k < words; k++) pop_word(c);
        wait_pops();
      end
      release_admission();

      // Old words of the rebuilt nodes
      if (ok) begin
        for (int k = 0; k < unlinked; k++) begin
          int i;
          int w;
          i = $urandom % (tree[c].size() - words);
          w = tree[c][i];
          tree[c].delete(i);
          free_word(c, w);
        end
        if (!shadow) inserts++;
        else if (words == 2) borrows++;
        else merges++;
      end

      @(negedge clk);
      check(int'(class_free) + int'(class_deferred) + tree[c].size() == depth_of(c), $sformatf(
            "round %0d: %0d free, %0d deferred and %0d in the tree, depth %0d", round, class_free,
            class_deferred, tree[c].size(), depth_of(c)));
    end
    $display("   %0d borrows, %0d merges and %0d inserts", borrows, merges, inserts);
    check(borrows != 0 && merges != 0, "borrows and merges both reached");

    // Drain and take back
    while (tree[c].size() > 0) free_random(c);
    settle_model();
    check(int'(class_free) == depth_of(c) && class_deferred == '0, $sformatf(
          "drained class %0d has %0d free and %0d deferred, depth %0d", c, class_free,
          class_deferred, depth_of(c)));
    take(1, c, depth_of(c) - reserve_of(c));
    check(tree[c].size() == depth_of(c) - reserve_of(c), "every word but the reserve taken again");
    check(int'(class_free) == reserve_of(c), $sformatf("class free %0d at the reserve", class_free));
    check_usage("after borrows and merges on the reserve");
  endtask

  initial begin
    active_part = 0;
    test_init();
    test_admission();
    test_deferred();
    test_release_time();
    test_wait_retry();
    test_random();
    test_shadow();
    test_accounts();
    test_backpressure();
    test_reserve_churn();
    $display("frees that waited for ready: %0d", free_waits);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_alloc failed");
    end
    $finish;
  end

endmodule
