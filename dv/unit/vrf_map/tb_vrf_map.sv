// Unit testbench of the VRF to partition map.
module tb;
  import hem_pkg::*;

`ifdef TB_CFG_REDUCED
  localparam hem_cfg_t CFG = HEM_CFG_REDUCED;
`else
  localparam hem_cfg_t CFG = HEM_CFG_PROOF;
`endif
  localparam int P = CFG.partitions;
  localparam int V = CFG.vrfs;
  localparam int QD = CFG.queue_depth;
  localparam int ANSWER_LIMIT = 16;  // cycles from request to answer under load
  // A delta is served within six cycles when every requester is busy, so a
  // new one every eight cycles never fills the delta queue.
  localparam int DELTA_GAP = 6;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // DUT
  hem_map_req_t map_wr = '0;
  hem_map_rsp_t map_wr_rsp;
  hem_map_req_t map_rd = '0;
  hem_map_rsp_t map_rd_rsp;
  hem_map_req_t query = '0;
  hem_map_rsp_t answer;
  hem_route_delta_t delta = '0;
  logic init_done = 1'b0;
  hem_mnt_root_t mnt_root = '0;
  hem_vrf_use_t [P-1:0][QD-1:0] queue_vrf = '0;
  hem_vrf_use_t [P-1:0] suspended_vrf = '0;
  hem_vrf_use_t engine_vrf = '0;
  hem_vrf_use_t fault_set = '0;
  hem_vrf_use_t fault_clear = '0;
  logic [VRF_W-1:0] fault_select = '0;
  logic fault_selected;
  logic [VRF_W:0] fault_count;
  hem_vrf_use_t fault_event;

  hem_vrf_map #(
      .CFG(CFG)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .map_wr_i       (map_wr),
      .map_wr_o       (map_wr_rsp),
      .map_rd_i       (map_rd),
      .map_rd_o       (map_rd_rsp),
      .part_query_i   (query),
      .part_answer_o  (answer),
      .route_delta_i  (delta),
      .init_done_i    (init_done),
      .mnt_root_i     (mnt_root),
      .queue_vrf_i    (queue_vrf),
      .suspended_vrf_i(suspended_vrf),
      .engine_vrf_i   (engine_vrf),
      .fault_set_i    (fault_set),
      .fault_clear_i  (fault_clear),
      .fault_select_i (fault_select),
      .fault_selected_o(fault_selected),
      .fault_count_o  (fault_count),
      .fault_event_o  (fault_event)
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
  // A map write is taken only when the VRF has no route, neither of its
  // roots is valid, and no command for it is queued, suspended or running.
  // A root write counts from the cycle after the sequencer presents it.
  bit last_faulted;  // faulted flag of the last read or query answer
  int part_of[int];
  int routes[int];
  bit trees[int][2];  // root valid per family
  int last_delta[int];  // cycle of the last delta handed over per VRF
  int last_root[int];  // cycle of the last root write per VRF

  function automatic bit has_tree(int vrf);
    return trees[vrf][0] || trees[vrf][1];
  endfunction
  int cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // REQUESTERS
  // Each holds valid until its answer, then drops it in the next cycle.
  task automatic do_read(int vrf, output int partition);
    int start;
    @(negedge clk);
    map_rd.valid = 1'b1;
    map_rd.vrf = VRF_W'(vrf);
    start = cycle;
    @(negedge clk);
    while (!map_rd_rsp.valid) @(negedge clk);
    map_rd.valid = 1'b0;
    check(map_rd_rsp.ok, "read answered ok");
    check(cycle - start <= ANSWER_LIMIT, $sformatf("read waited %0d cycles", cycle - start));
    partition = int'(map_rd_rsp.partition);
    last_faulted = map_rd_rsp.faulted;
  endtask

  task automatic do_query(int vrf, output int partition);
    int start;
    @(negedge clk);
    query.valid = 1'b1;
    query.vrf = VRF_W'(vrf);
    start = cycle;
    @(negedge clk);
    while (!answer.valid) @(negedge clk);
    query.valid = 1'b0;
    check(answer.ok, "query answered ok");
    check(cycle - start <= ANSWER_LIMIT, $sformatf("query waited %0d cycles", cycle - start));
    partition = int'(answer.partition);
    last_faulted = answer.faulted;
  endtask

  task automatic do_write(int vrf, int partition, output bit ok);
    int start;
    @(negedge clk);
    map_wr.valid = 1'b1;
    map_wr.vrf = VRF_W'(vrf);
    map_wr.partition = PART_W'(partition);
    start = cycle;
    @(negedge clk);
    while (!map_wr_rsp.valid) @(negedge clk);
    map_wr.valid = 1'b0;
    ok = map_wr_rsp.ok;
    check(cycle - start <= ANSWER_LIMIT, $sformatf("write waited %0d cycles", cycle - start));
    if (ok) part_of[vrf] = partition;
  endtask

  // ENGINE
  // The engine runs one command at a time and hands over a route delta when
  // that command completes, so the delta's VRF is on engine_vrf in the same
  // cycle. Requesters that model a running command share it through a lock.
  semaphore engine_lock = new(1);

  task automatic do_delta(int vrf, bit decrement);
    engine_lock.get(1);
    @(negedge clk);
    engine_vrf = '{valid: 1'b1, vrf: VRF_W'(vrf)};
    delta.valid = 1'b1;
    delta.vrf = VRF_W'(vrf);
    delta.decrement = decrement;
    routes[vrf] += decrement ? -1 : 1;
    last_delta[vrf] = cycle;
    @(negedge clk);
    delta.valid = 1'b0;
    engine_vrf  = '0;
    engine_lock.put(1);
  endtask

  // SEQUENCER
  // A root-table write of the maintenance sequencer, one cycle long. The
  // root table is written at most once per frame.
  task automatic do_root(int vrf, bit family, bit valid);
    @(negedge clk);
    mnt_root = '0;
    mnt_root.op = MNT_WRITE;
    mnt_root.family = family;
    mnt_root.vrf = VRF_W'(vrf);
    mnt_root.root.valid = valid;
    if (init_done) begin
      trees[vrf][family] = valid;
      last_root[vrf] = cycle;
    end
    @(negedge clk);
    mnt_root = '0;
  endtask

  task automatic reset_all();
    rst_n = 1'b0;
    init_done = 1'b0;
    mnt_root = '0;
    for (int v = 0; v < V; v++) begin
      part_of[v] = 0;
      routes[v] = 0;
      trees[v][0] = 0;
      trees[v][1] = 0;
      last_delta[v] = -1000;
      last_root[v] = -1000;
    end
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Block init ends long after the map's own walk.
  task automatic finish_init();
    repeat (V + 2) @(negedge clk);
    init_done = 1'b1;
  endtask

  // TESTS
  task automatic test_init();
    int start;
    int partition;
    $display("-- init and reads");
    reset_all();
    start = cycle;
    @(negedge clk);
    query.valid = 1'b1;
    query.vrf   = VRF_W'(V - 1);
    while (!answer.valid) @(negedge clk);
    query.valid = 1'b0;
    $display("   first query answered after %0d cycles", cycle - start);
    check(cycle - start >= V, "no answer before the init walk ends");
    check(answer.partition == '0, "VRF in partition 0 after init");
    for (int v = 0; v < V; v++) begin
      do_read(v, partition);
      check(partition == 0, $sformatf("VRF %0d in partition %0d after init", v, partition));
    end
  endtask

  task automatic test_rules();
    int partition;
    bit ok;
    int v;
    $display("-- map write rules");
    reset_all();
    // Root writes of the sequencer's init are not counted.
    repeat (V + 2) @(negedge clk);
    do_root(V - 2, 1'b0, 1'b1);
    do_root(V - 2, 1'b1, 1'b1);
    init_done = 1'b1;
    v = V - 2;

    // empty and idle: taken
    do_write(v, 1, ok);
    check(ok, "write to an empty idle VRF taken");
    do_read(v, partition);
    check(partition == 1, "read returns the new partition");
    do_query(v, partition);
    check(partition == 1, "query returns the new partition");

    // routes: refused, nothing changes
    do_delta(v, 0);
    do_delta(v, 0);
    do_delta(v, 0);
    repeat (4) @(negedge clk);
    do_write(v, 0, ok);
    check(!ok, "write to a VRF with routes refused");
    do_read(v, partition);
    check(partition == 1, "refused write left the map");
    do_delta(v, 1);
    do_delta(v, 1);
    repeat (4) @(negedge clk);
    do_write(v, 0, ok);
    check(!ok, "write to a VRF with one route refused");
    do_delta(v, 1);
    repeat (4) @(negedge clk);
    do_write(v, 0, ok);
    check(ok, "write after the last route left taken");

    // a delta handed over just before the write counts
    @(negedge clk);
    engine_vrf = '{valid: 1'b1, vrf: VRF_W'(v)};
    delta.valid = 1'b1;
    delta.vrf = VRF_W'(v);
    delta.decrement = 1'b0;
    map_wr.valid = 1'b1;
    map_wr.vrf = VRF_W'(v);
    map_wr.partition = PART_W'(1);
    @(negedge clk);
    delta.valid = 1'b0;
    engine_vrf  = '0;
    routes[v]   = 1;
    while (!map_wr_rsp.valid) @(negedge clk);
    map_wr.valid = 1'b0;
    check(!map_wr_rsp.ok, "write racing a route delta refused");
    do_delta(v, 1);
    repeat (4) @(negedge clk);

    // busy: a queued, suspended or running command for the VRF
    for (int p = 0; p < P; p++) begin
      for (int q = 0; q < QD; q++) begin
        queue_vrf[p][q] = '{valid: 1'b1, vrf: VRF_W'(v)};
        do_write(v, 1, ok);
        check(!ok, $sformatf(
              "write refused with a command queued in slot %0d of partition %0d", q, p));
        queue_vrf[p][q] = '{valid: 1'b0, vrf: VRF_W'(v)};
        queue_vrf[p][q].valid = 1'b1;
        queue_vrf[p][q].vrf = VRF_W'((v + 1) % V);
        do_write(v, 1, ok);
        check(ok == 1'b1, "another VRF's queued command does not block");
        part_of[v] = ok ? 1 : part_of[v];
        queue_vrf[p][q] = '0;
        do_write(v, 0, ok);
        check(ok, "write back to partition 0");
      end
      suspended_vrf[p] = '{valid: 1'b1, vrf: VRF_W'(v)};
      do_write(v, 1, ok);
      check(!ok, $sformatf("write refused with a suspended command in partition %0d", p));
      suspended_vrf[p] = '0;
    end
    engine_vrf = '{valid: 1'b1, vrf: VRF_W'(v)};
    do_write(v, 1, ok);
    check(!ok, "write refused with the command on the engine");
    engine_vrf = '0;
    do_write(v, 1, ok);
    check(ok, "write taken once idle");
    do_read(v, partition);
    check(partition == 1, "final partition");
    test_tree_rules(v);
  endtask

  // A tree without a counted route: the start entry of a two-leaf insert
  // was never written, its boundary stayed, and every counted route has
  // been deleted since.
  task automatic test_tree_rules(int v);
    int partition;
    bit ok;
    for (int family = 0; family < 2; family++) begin
      do_delta(v, 0);
      do_root(v, 1'(family), 1'b1);
      repeat (12) @(negedge clk);
      do_delta(v, 1);
      repeat (12) @(negedge clk);
      do_write(v, 0, ok);
      check(!ok, $sformatf("write refused with a family %0d tree and no route", family));
      do_read(v, partition);
      check(partition == part_of[v], "refused write for a tree left the map");
      do_root(v, 1'(family), 1'b0);
      repeat (12) @(negedge clk);
      do_write(v, 0, ok);
      check(ok, $sformatf("write taken once the family %0d root is invalid", family));
      do_write(v, 1, ok);
      check(ok, "write back taken");
    end

    // both trees, cleared one at a time
    do_root(v, 1'b0, 1'b1);
    repeat (10) @(negedge clk);
    do_root(v, 1'b1, 1'b1);
    repeat (10) @(negedge clk);
    do_root(v, 1'b0, 1'b0);
    repeat (10) @(negedge clk);
    do_write(v, 0, ok);
    check(!ok, "write refused while the second tree remains");
    do_root(v, 1'b1, 1'b0);
    repeat (10) @(negedge clk);
    do_write(v, 0, ok);
    check(ok, "write taken once both roots are invalid");

    // a root write still queued counts, in both directions
    do_root(v, 1'b1, 1'b1);
    do_write(v, 1, ok);
    check(!ok, "write right after a root became valid refused");
    do_root(v, 1'b1, 1'b0);
    do_write(v, 1, ok);
    check(ok, "write right after the root became invalid taken");

    // a rewrite of the same valid root, as a scrubber repair makes it
    do_root(v, 1'b0, 1'b1);
    repeat (10) @(negedge clk);
    do_root(v, 1'b0, 1'b1);
    repeat (10) @(negedge clk);
    do_write(v, 0, ok);
    check(!ok, "write refused after a root rewrite");
    do_root(v, 1'b0, 1'b0);
    repeat (10) @(negedge clk);

    // another VRF's tree does not block
    do_root((v + 1) % V, 1'b0, 1'b1);
    repeat (10) @(negedge clk);
    do_write(v, 0, ok);
    check(ok, "another VRF's tree does not block");
    do_root((v + 1) % V, 1'b0, 1'b0);
    repeat (10) @(negedge clk);
    do_read(v, partition);
    check(partition == 0, "final partition after the tree rules");
  endtask

  // Every requester at once, with route deltas, against the model.
  bit stop_random;
  int answers[3];

  task automatic random_reader();
    int v;
    int partition;
    while (!stop_random) begin
      v = $urandom % V;
      do_read(v, partition);
      check(partition == part_of[v], $sformatf(
            "read of VRF %0d gave %0d, model %0d", v, partition, part_of[v]));
      answers[0]++;
    end
  endtask

  task automatic random_querier();
    int v;
    int partition;
    while (!stop_random) begin
      v = $urandom % V;
      do_query(v, partition);
      check(partition == part_of[v], $sformatf(
            "query of VRF %0d gave %0d, model %0d", v, partition, part_of[v]));
      answers[1]++;
    end
  endtask

  task automatic random_writer();
    int v;
    int start;
    bit ok;
    bit busy;
    while (!stop_random) begin
      v = $urandom % V;
      busy = $urandom % 4 == 0;
      if (busy) begin
        engine_lock.get(1);
        engine_vrf = '{valid: 1'b1, vrf: VRF_W'(v)};
      end
      start = cycle;
      do_write(v, $urandom % P, ok);
      if (busy) begin
        check(!ok, "random write to a busy VRF refused");
        engine_vrf = '0;
        engine_lock.put(1);
      end else if (last_delta[v] >= start || last_root[v] >= start) begin
        // a delta or root write during the write may land on either side
      end else if (routes[v] != 0) begin
        check(!ok, $sformatf("random write to VRF %0d with %0d routes refused", v, routes[v]));
      end else if (has_tree(v)) begin
        check(!ok, $sformatf("random write to VRF %0d with a tree refused", v));
      end else if (cycle - last_delta[v] > 20) begin
        check(ok, $sformatf("random write to empty idle VRF %0d taken", v));
      end
      answers[2]++;
    end
  endtask

  // Route deltas, and root writes spaced by at least a frame, share the
  // delta queue, so each is followed by its own gap.
  task automatic random_deltas();
    int v;
    while (!stop_random) begin
      v = $urandom % V;
      if ($urandom % 4 == 0) begin
        do_root(v, 1'($urandom % 2), 1'($urandom % 3 == 0));
        repeat (DELTA_GAP + 4 + $urandom % 6) @(negedge clk);
      end else begin
        if (routes[v] > 0 && $urandom % 2 == 0) do_delta(v, 1);
        else if ($urandom % 3 == 0) do_delta(v, 0);
        repeat (DELTA_GAP + $urandom % 6) @(negedge clk);
      end
    end
    // leave every VRF empty
    for (int k = 0; k < V; k++) begin
      while (routes[k] > 0) begin
        do_delta(k, 1);
        repeat (DELTA_GAP) @(negedge clk);
      end
      for (int family = 0; family < 2; family++) begin
        if (trees[k][family]) begin
          do_root(k, 1'(family), 1'b0);
          repeat (DELTA_GAP + 4) @(negedge clk);
        end
      end
    end
  endtask

  task automatic test_random();
    bit ok;
    $display("-- every requester at once");
    reset_all();
    finish_init();
    stop_random = 0;
    answers = '{0, 0, 0};
    fork
      random_reader();
      random_querier();
      random_writer();
      random_deltas();
      begin
        repeat (20000) @(negedge clk);
        stop_random = 1;
      end
    join
    $display("   %0d reads, %0d queries, %0d writes", answers[0], answers[1], answers[2]);
    check(answers[0] > 100 && answers[1] > 100 && answers[2] > 100, "no requester starved");
    repeat (10) @(negedge clk);
    for (int v = 0; v < V; v++) begin
      do_write(v, (v + 1) % P, ok);
      check(ok, $sformatf("VRF %0d empty again after its deltas and root writes", v));
    end
  endtask

  // FAULTED FLAGS
  bit faulted_model[int];
  int fault_events;

  always @(posedge clk) begin
    if (rst_n && fault_event.valid === 1'b1) fault_events++;
  end

  task automatic pulse_fault(bit set, bit clear, int set_vrf, int clear_vrf);
    @(negedge clk);
    fault_set = '{valid: set, vrf: VRF_W'(set_vrf)};
    fault_clear = '{valid: clear, vrf: VRF_W'(clear_vrf)};
    if (clear) faulted_model[clear_vrf] = 0;
    if (set) faulted_model[set_vrf] = 1;
    @(negedge clk);
    fault_set = '0;
    fault_clear = '0;
  endtask

  function automatic int faulted_total();
    int total;
    total = 0;
    for (int v = 0; v < V; v++) total += faulted_model[v];
    return total;
  endfunction

  task automatic check_flags(string when);
    int partition;
    for (int v = 0; v < V; v++) begin
      @(negedge clk);
      fault_select = VRF_W'(v);
      @(negedge clk);
      check(fault_selected === faulted_model[v], $sformatf(
            "%s: VRF %0d selected flag %b, model %b", when, v, fault_selected, faulted_model[v]));
      do_query(v, partition);
      check(last_faulted === faulted_model[v], $sformatf("%s: query flag of VRF %0d", when, v));
      do_read(v, partition);
      check(last_faulted === faulted_model[v], $sformatf("%s: read flag of VRF %0d", when, v));
    end
    check(fault_count == (VRF_W + 1)'(faulted_total()), $sformatf(
          "%s: %0d faulted VRFs counted, model %0d", when, fault_count, faulted_total()));
  endtask

  task automatic test_faulted();
    int events_before;
    $display("-- faulted flags");
    reset_all();
    for (int v = 0; v < V; v++) faulted_model[v] = 0;
    fault_events = 0;
    finish_init();
    check_flags("after reset");

    // first set of a VRF raises an event, a repeated set does not
    pulse_fault(1, 0, 1, 0);
    pulse_fault(1, 0, 1, 0);
    pulse_fault(1, 0, V - 1, 0);
    @(negedge clk);
    check(fault_events == 2, $sformatf("%0d fault events for two new flags", fault_events));
    check_flags("after sets");

    // a clear of a VRF without the flag changes nothing
    pulse_fault(0, 1, 0, 0);
    check_flags("after a clear of a clean VRF");

    // set and clear of one VRF in one cycle leave it set
    events_before = fault_events;
    pulse_fault(0, 1, 0, 1);
    pulse_fault(1, 1, 1, 1);
    @(negedge clk);
    check(fault_events == events_before + 1, "set racing a clear raises one event");
    check_flags("after a set racing a clear");

    // set of one VRF and clear of another in one cycle
    if (V > 2) begin
      pulse_fault(1, 1, 2, V - 1);
      check_flags("after a set and a clear of two VRFs");
    end

    // map writes and route counts ignore the flag
    begin
      bit ok;
      do_write(1, 1, ok);
      check(ok, "map write of a faulted VRF taken");
      check_flags("after a map write");
    end

    // random sets and clears against the model
    for (int n = 0; n < 200; n++) begin
      pulse_fault(1'($urandom % 2), 1'($urandom % 2), int'($urandom % V), int'($urandom % V));
      // the model applies the clear first, so set wins a race
    end
    check_flags("after random sets and clears");

    // reset clears every flag
    reset_all();
    for (int v = 0; v < V; v++) faulted_model[v] = 0;
    repeat (V + 2) @(negedge clk);
    check_flags("after a second reset");
  endtask

  initial begin
    stop_random = 0;
    test_init();
    test_rules();
    test_random();
    test_faulted();
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_vrf_map failed");
    end
    $finish;
  end

endmodule
