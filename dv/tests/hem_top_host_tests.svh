  // HOST PATH AT MEMORY LATENCY AND THE SCHEDULER'S DEBT
  localparam int unsigned HOST_TEST_BASE = 9000;
  localparam int unsigned HOST_READ_LATENCY = 200;  // cycles, host round trip
  localparam int unsigned HOST_WRITE_LATENCY = 200;
  localparam int unsigned HOST_JITTER = 50;
  localparam int unsigned HOST_READY_PCT = 80;  // ready and valid gaps of the memory

  string host_tests[$] = '{
      "host_rate",
      "isolation_latency",
      "axi_read_burst_error",
      "debt_weight",
      "debt_victim",
      "reset_latency"
  };

  // The check that reads of different partitions never share an AXI ID is
  // on in axi_read_burst_error, where reads of three partitions are in
  // flight at once.

  // Dispatch number of a test of this list, 0 when it is not one
  function automatic int unsigned host_number(string name);
    foreach (host_tests[i]) if (host_tests[i] == name) return HOST_TEST_BASE + i + 1;
    return 0;
  endfunction

  function automatic void host_long_latency(bit ready_gaps);
    id_shared = 0;
    u_mem.set_latency(HOST_READ_LATENCY, HOST_WRITE_LATENCY, HOST_JITTER);
    if (ready_gaps) u_mem.set_ready(HOST_READY_PCT);
    note($sformatf("host memory: reads %0d and writes %0d cycles, +-%0d, ready %0d%%",
                   HOST_READ_LATENCY, HOST_WRITE_LATENCY, HOST_JITTER,
                   ready_gaps ? HOST_READY_PCT : 100));
  endfunction

  function automatic void host_id_report();
    $display("MEASURE host reads under an AXI ID open for another partition: %0d", id_shared);
  endfunction

  // Reads of a partition's ring by length, and the most open at once
  function automatic void fetch_report(int unsigned p, longint unsigned since);
    int unsigned by_beats[int unsigned];
    string text = "";
    for (int i = 0; i < fetches[p].size(); i++) begin
      if (fetches[p][i].cycle < since) continue;
      if (!by_beats.exists(fetches[p][i].beats)) by_beats[fetches[p][i].beats] = 0;
      by_beats[fetches[p][i].beats]++;
    end
    foreach (by_beats[b]) text = {text, $sformatf(" %0d of %0d beats", by_beats[b], b)};
    $display("MEASURE partition %0d ring reads:%s", p, text);
  endfunction

  // COMMAND RATE OF A LONE PARTITION
  // Partition 0 streams inserts of /16 routes, six per VRF, so that every
  // table stays within one node and no command splits. The rate is taken
  // between completions, after the first few, so the ring's first fill is
  // left out.
  localparam int unsigned RATE_VRFS = 32;  // per phase
  localparam int unsigned RATE_ROUTES = 6;  // per VRF
  localparam int unsigned RATE_WARMUP = 16;  // completions left out
  localparam int unsigned RATE_FIRST_VRF = 160;
  localparam int unsigned RATE_PER_MILLE_MIN = 900;  // of the rate at 2 cycles

  task automatic rate_phase(int unsigned first_vrf, string what, output real rate);
    int unsigned earlier = done_cycles[0].size();
    int unsigned count = RATE_VRFS * RATE_ROUTES;
    longint unsigned first_done;
    longint unsigned last_done;
    int unsigned vrfs[$];
    for (int unsigned v = 0; v < RATE_VRFS; v++) vrfs.push_back(first_vrf + v);
    gen.traffic_vrfs = vrfs;
    traffic_on = 1'b1;
    for (int unsigned r = 0; r < RATE_ROUTES; r++) begin
      for (int unsigned v = 0; v < RATE_VRFS; v++) begin
        ins(0, first_vrf + v, FAM_V4, ip4(10, 2 * r, 0, 0), 16, 20'(v * RATE_ROUTES + r + 1),
            (v % 2) == 1);
      end
    end
    doorbell(0);
    wait_commands(400000);
    traffic_on = 1'b0;
    if (done_cycles[0].size() - earlier != count) begin
      fail($sformatf("%s: %0d completions for %0d commands", what, done_cycles[0].size() - earlier,
                     count));
      rate = 0.0;
      return;
    end
    first_done = done_cycles[0][earlier+RATE_WARMUP];
    last_done = done_cycles[0][earlier+count-1];
    rate = 1000.0 * real'(count - 1 - RATE_WARMUP) / real'(last_done - first_done);
    $display("MEASURE host_rate %s: %0d commands in %0d cycles after the first %0d, %0.2f per 1000 cycles",
             what, count - 1 - RATE_WARMUP, last_done - first_done, RATE_WARMUP, rate);
    sweep(vrfs, 2);
  endtask

  task automatic test_host_rate();
    real short_rate;
    real long_rate;
    int unsigned per_mille;
    longint unsigned long_start;
    start_test(7, 7);
    rate_phase(RATE_FIRST_VRF, "round trip 2 cycles", short_rate);
    host_long_latency(1'b0);
    long_start = cyc;
    rate_phase(RATE_FIRST_VRF + RATE_VRFS, $sformatf("round trip %0d +-%0d cycles",
                                                   HOST_READ_LATENCY, HOST_JITTER), long_rate);
    fetch_report(0, long_start);
    per_mille = (short_rate > 0.0) ? int'(1000.0 * long_rate / short_rate) : 0;
    $display("MEASURE host_rate: %0d per mille of the rate at 2 cycles, target at least %0d (%s)",
             per_mille, RATE_PER_MILLE_MIN, target_text(per_mille >= RATE_PER_MILLE_MIN));
    if (per_mille < RATE_PER_MILLE_MIN) begin
      fail($sformatf("a lone partition reaches %0d per mille of its command rate at %0d cycles",
                     per_mille, HOST_READ_LATENCY));
    end else begin
      pass();
    end
    expect_status_count(ST_SUCCESS, 2 * RATE_VRFS * RATE_ROUTES);
    host_id_report();
  endtask

  // ISOLATION AT THE HOST ROUND TRIP
  // The isolation target of the top_isolation test, weights 16 and 16, with
  // both the victim's unloaded and loaded latency taken at the long round
  // trip.
  task automatic test_isolation_latency();
    int unloaded[$];
    int loaded[$];
    start_test(6, 6);
    host_long_latency(1'b0);
    map_vrf(141, 1, 1'b1);
    map_vrf(142, 2, 1'b1);
    gen.traffic_vrfs = '{141, 142};
    traffic_on = 1'b1;
    reg_write(REG_MAX_WEIGHT, 16);
    reg_write(preg(1, P_WEIGHT), 16);
    reg_write(preg(2, P_WEIGHT), 16);
    victim_commands(2, 142, 30, unloaded);
    latency_report("victim alone at the long round trip, weights 16 and 16", unloaded);

    flood_on = 1'b1;
    fork
      flood(1, 141);
    join_none
    repeat (2000) @(posedge clk);
    measure_start();
    victim_commands(2, 142, 30, loaded);
    void'(measure_stop("full rate while partition 1 floods"));
    lookup_targets("full rate while partition 1 floods");
    latency_report("victim under flood at the long round trip, weights 16 and 16", loaded);
    isolation_check("isolation at the long round trip", unloaded, loaded);
    flood_on = 1'b0;
    wait_commands(400000);
    traffic_on = 1'b0;
    wait_lookups();
    host_id_report();
  endtask

  // READ ERRORS INSIDE A BURST
  // Partition 1 has a ring of eight commands. Each case starts with the
  // partition idle, writes four commands and rings once, so the four are
  // fetched together, and answers one beat of one of them with SLVERR.
  // Partitions 2 and 3 flood all along.
  localparam int unsigned BURST_RING_LOG2 = 3;
  localparam int unsigned BURST_COMMANDS = 4;
  localparam int unsigned BURST_VRF = 200;
  localparam int unsigned BURST_SETTLE = 3000;  // cycles for anything wrongly run to show

  int unsigned burst_route = 0;

  function automatic void burst_filler();
    ins(1, BURST_VRF + 3, FAM_V4, ip4(30, burst_route % 200, 0, 0), 16, 20'(burst_route + 1));
    burst_route++;
  endfunction

  task automatic burst_error_case(int unsigned start, int unsigned bad, int unsigned beat,
                                  string what);
    int unsigned bad_index = (start + bad) % (1 << BURST_RING_LOG2);
    int unsigned first_fetch;
    int unsigned stored_before;
    int unsigned others_stopped;
    int unsigned others_after;
    int unsigned beats_expected;
    logic [31:0] data;
    longint unsigned wait_start;
    logic [KEY_W-1:0] prefix;

    note($sformatf("burst error case: %s, commands %0d to %0d, SLVERR on beat %0d of command %0d", what,
                   start, (start + BURST_COMMANDS - 1) % (1 << BURST_RING_LOG2), beat,
                   bad_index));
    while (sw_cmd_prod[1] != start || sw_queue[1].size() != 0) begin
      burst_filler();
      wait_partition(1, 400000);
    end
    wait_partition(1, 400000);

    // One insert and delete pair after another, so that a command run twice
    // or out of order changes a status
    stored_before = stored_count[1];
    first_fetch = fetches[1].size();
    u_mem.arm_read_beat_error(cmd_base[1] + 64'(32 * bad_index + 16 * beat));
    for (int unsigned k = 0; k < BURST_COMMANDS; k++) begin
      prefix = ip4(20, burst_route % 200, 0, 0);
      if (k % 2 == 0) ins(1, BURST_VRF + k / 2, FAM_V4, prefix, 16, 20'(k + 1), 1'b0);
      else del(1, BURST_VRF + k / 2, FAM_V4, prefix, 16, 1'b0);
      if (k % 2 == 1) burst_route++;
    end
    doorbell(1);

    // The partition stops
    wait_start = cyc;
    do begin
      reg_read(REG_RING_STOPPED, data);
      kick();
      if (cyc - wait_start > 50000) break;
    end while (!data[1]);
    if (!data[1]) fail($sformatf("%s: RING_STOPPED bit 1 not set in %0d cycles", what,
                                 cyc - wait_start));
    others_stopped = stored_count[2] + stored_count[3];

    // Everything ahead of the bad command completes, nothing from it on
    wait_start = cyc;
    while (stored_count[1] - stored_before < bad && cyc - wait_start < 50000) begin
      @(posedge clk);
      kick();
    end
    repeat (BURST_SETTLE) @(posedge clk);
    kick();
    if (stored_count[1] - stored_before != bad) begin
      fail($sformatf("%s: %0d completions before the restart, expected %0d", what,
                     stored_count[1] - stored_before, bad));
    end else begin
      pass();
    end
    if (submitted[1].size() != BURST_COMMANDS - bad || submitted[1].size() == 0 ||
        submitted[1][0].index != bad_index) begin
      fail($sformatf("%s: %0d commands left, the first at %0d, expected %0d from %0d", what,
                     submitted[1].size(), (submitted[1].size() != 0) ? submitted[1][0].index : 0,
                     BURST_COMMANDS - bad, bad_index));
    end
    reg_expect(preg(1, P_CMD_CONS), bad_index, 32'hFFFF, $sformatf(
               "%s: partition 1 CMD_CONS", what));
    reg_expect(preg(1, P_STATUS), 32'h5, 32'h7, $sformatf(
               "%s: partition 1 STATUS (STOPPED, SLVERR)", what));
    reg_expect(REG_RING_STOPPED, 32'h2, 32'hF, $sformatf("%s: RING_STOPPED", what));
    reg_expect(REG_IRQ_STATUS, IRQ_RING_ERROR, IRQ_RING_ERROR, $sformatf(
               "%s: IRQ_STATUS.RING_ERROR", what));

    // The four commands in one read, split only at the ring's end
    beats_expected = 2 * ((start + BURST_COMMANDS <= (1 << BURST_RING_LOG2)) ? BURST_COMMANDS :
                          (1 << BURST_RING_LOG2) - start);
    if (fetches[1].size() <= first_fetch) begin
      fail($sformatf("%s: no read of partition 1's ring seen", what));
    end else if (fetches[1][first_fetch].first != start ||
                 fetches[1][first_fetch].beats != beats_expected) begin
      fail($sformatf("%s: first read at command %0d of %0d beats, expected %0d beats from %0d",
                     what, fetches[1][first_fetch].first, fetches[1][first_fetch].beats,
                     beats_expected, start));
    end else begin
      pass();
    end

    // The other partitions run on while partition 1 is stopped
    others_after = stored_count[2] + stored_count[3];
    if (others_after <= others_stopped) begin
      fail($sformatf("%s: partitions 2 and 3 completed nothing while partition 1 was stopped",
                     what));
    end else begin
      pass();
    end

    // Restart: the rest runs once, in order
    reg_write(REG_IRQ_STATUS, IRQ_RING_ERROR);
    reg_write(preg(1, P_CTRL), CTRL_ENABLE | CTRL_RESTART);
    wait_partition(1, 400000);
    reg_expect(preg(1, P_STATUS), 32'h0, 32'h1, $sformatf(
               "%s: partition 1 STATUS.STOPPED after the restart", what));
    if (u_mem.beat_err_armed) fail($sformatf("%s: the armed beat error was never read", what));
  endtask

  task automatic test_axi_read_burst_error();
    int unsigned vrfs[$];
    start_test(BURST_RING_LOG2, 5);
    host_long_latency(1'b1);
    id_check_on = 1'b1;
    for (int v = 0; v < 4; v++) begin
      map_vrf(BURST_VRF + v, 1, 1'b1);
      vrfs.push_back(BURST_VRF + v);
    end
    map_vrf(BURST_VRF + 4, 2, 1'b1);
    map_vrf(BURST_VRF + 5, 3, 1'b1);
    vrfs.push_back(BURST_VRF + 4);
    vrfs.push_back(BURST_VRF + 5);
    reg_write(REG_IRQ_ENABLE, IRQ_RING_ERROR);
    gen.traffic_vrfs = vrfs;
    traffic_on = 1'b1;
    burst_route = 0;
    flood_on = 1'b1;
    fork
      flood(2, BURST_VRF + 4);
      flood(3, BURST_VRF + 5);
    join_none

    burst_error_case(0, 0, 0, "first command, first beat");
    burst_error_case(4, 1, 1, "second command, last beat");
    burst_error_case(0, 2, 0, "third command, first beat");
    burst_error_case(4, BURST_COMMANDS - 1, 1, "last command, last beat");
    burst_error_case(6, 1, 1, "last command before the ring's end");
    burst_error_case(6, 2, 0, "first command after the ring's end");

    flood_on = 1'b0;
    wait_commands(400000);
    traffic_on = 1'b0;
    sweep(vrfs, 4);
    host_id_report();
  endtask

  // DEBT OF A PARTITION THAT POSTS ONE COMMAND AT A TIME
  // Partition 1 (weight 1) posts its next command as soon as the last one
  // completes, far faster than its share, while partition 2 (weight 16,
  // MAX_WEIGHT 16) floods. Both run the same commands: an insert or a
  // delete of a /16 in a table of one node, one probe and one write.
  //
  // Tolerance. Over a window the scheduler makes R rounds. Each credits
  // partition 1 at most w1 (whether it waits or is idle in debt) and
  // partition 2, always eligible, exactly w2. A deficit lies between minus
  // one step's charge (C * M) and one weight. With F the frames of each
  // partition's steps and M = w2:
  //   M * F1 <= w1 * R + w1 + C * M,   M * F2 >= w2 * R - w2 - C * M,
  // so F1 <= (w1 / w2) * (F2 + C + 1) + w1 / w2 + C. The steps of both
  // partitions are alike and differ only by their slot waits, so with f
  // the frames of one step, f_max / f_min <= 3/2 (a step holds the probe's
  // 4 frames at least and waits at most 2 frames more), and C = f_max.
  // In commands: n1 <= (w1 / w2) * (n2 + 2) * 3/2 + 3/2 + 1.
  localparam int unsigned DEBT_POSTER_WEIGHT = 1;
  localparam int unsigned DEBT_STEADY_WEIGHT = 16;
  localparam int unsigned DEBT_WINDOW = 320;  // completions of the steady partition
  localparam real DEBT_STEP_RATIO = 1.5;  // f_max / f_min

  bit poster_on = 1'b0;

  task automatic poster(int unsigned p, int unsigned vrf);
    int unsigned i = 0;
    while (poster_on) begin
      if (i % 2 == 0) ins(p, vrf, FAM_V4, ip4(10, (i / 2) % 7, 0, 0), 16, 20'(i + 1));
      else del(p, vrf, FAM_V4, ip4(10, (i / 2) % 7, 0, 0), 16);
      i++;
      while (sw_queue[p].size() != 0 || submitted[p].size() != 0) @(posedge clk);
    end
  endtask

  task automatic test_debt_weight();
    int unsigned poster_start;
    int unsigned steady_start;
    int unsigned poster_count;
    int unsigned steady_count;
    real limit;
    longint unsigned start;
    start_test(6, 6);
    map_vrf(210, 1, 1'b1);
    map_vrf(211, 2, 1'b1);
    ins(1, 210, FAM_V4, ip4(10, 200, 0, 0), 16, 20'h210);  // keeps each table from emptying
    ins(2, 211, FAM_V4, ip4(10, 200, 0, 0), 16, 20'h211);
    wait_commands();
    reg_write(REG_MAX_WEIGHT, DEBT_STEADY_WEIGHT);
    reg_write(preg(1, P_WEIGHT), DEBT_POSTER_WEIGHT);
    reg_write(preg(2, P_WEIGHT), DEBT_STEADY_WEIGHT);
    gen.traffic_vrfs = '{210, 211};
    traffic_on = 1'b1;

    flood_on  = 1'b1;
    poster_on = 1'b1;
    fork
      flood(2, 211);
      poster(1, 210);
    join_none
    repeat (3000) @(posedge clk);
    poster_start = stored_count[1];
    steady_start = stored_count[2];
    start = cyc;
    while (stored_count[2] - steady_start < DEBT_WINDOW) begin
      @(posedge clk);
      if (cyc - start > 400000) break;
    end
    poster_count = stored_count[1] - poster_start;
    steady_count = stored_count[2] - steady_start;
    poster_on = 1'b0;
    flood_on = 1'b0;

    limit = real'(DEBT_POSTER_WEIGHT) / real'(DEBT_STEADY_WEIGHT) * real'(steady_count + 2) *
        DEBT_STEP_RATIO + DEBT_STEP_RATIO + 1.0;
    $display("MEASURE debt_weight: %0d commands of the weight %0d partition against %0d of the weight %0d partition in %0d cycles, at most %0.1f allowed (%s)",
             poster_count, DEBT_POSTER_WEIGHT, steady_count, DEBT_STEADY_WEIGHT, cyc - start,
             limit, target_text(real'(poster_count) <= limit));
    if (steady_count < DEBT_WINDOW) begin
      fail($sformatf("steady partition completed %0d commands in %0d cycles", steady_count,
                     cyc - start));
    end else if (real'(poster_count) > limit || poster_count == 0) begin
      fail($sformatf("weight %0d partition posting one at a time completed %0d commands against %0d of weight %0d, allowed 1 to %0.1f",
                     DEBT_POSTER_WEIGHT, poster_count, steady_count, DEBT_STEADY_WEIGHT, limit));
    end else begin
      pass();
    end
    wait_commands(400000);
    traffic_on = 1'b0;
    sweep('{210, 211}, 4);
  endtask

  // A PARTITION WITHIN ITS SHARE AGAINST A FLOODER
  // Partition 2 at weight 1 against partition 1 at weight 16 sends one
  // command and then waits DEBT_VICTIM_GAP cycles after its completion. A
  // step leaves it at most 16 f frames in debt, repaid at one a round, and
  // with only the flooder eligible a round lasts about a frame (a flooder
  // step of f frames is repaid in f rounds). With f at most 6 frames the
  // debt is gone after 960 cycles, and the gap is about twice that.
  localparam int unsigned DEBT_VICTIM_GAP = 2000;
  localparam int unsigned DEBT_VICTIM_COMMANDS = 30;

  task automatic paced_commands(int unsigned p, int unsigned vrf, ref int latency[$]);
    latency.delete();
    for (int i = 0; i < DEBT_VICTIM_COMMANDS; i++) begin
      int done_before = cpl_latency[p].size();
      if (i % 2 == 0) ins(p, vrf, FAM_V4, ip4(20, i, 0, 0), 24, 20'(i + 1));
      else del(p, vrf, FAM_V4, ip4(20, i - 1, 0, 0), 24);
      wait_partition(p, 400000);
      if (cpl_latency[p].size() > done_before) latency.push_back(cpl_latency[p][$]);
      repeat (DEBT_VICTIM_GAP + $urandom_range(500)) @(posedge clk);
      kick();
    end
  endtask

  task automatic test_debt_victim();
    int unloaded[$];
    int loaded[$];
    start_test(6, 6);
    map_vrf(221, 1, 1'b1);
    map_vrf(222, 2, 1'b1);
    ins(2, 222, FAM_V4, ip4(10, 200, 0, 0), 16, 20'h222);  // keeps the table from emptying
    wait_commands();
    gen.traffic_vrfs = '{221, 222};
    traffic_on = 1'b1;
    reg_write(REG_MAX_WEIGHT, 16);
    reg_write(preg(1, P_WEIGHT), 16);
    reg_write(preg(2, P_WEIGHT), 1);
    paced_commands(2, 222, unloaded);
    latency_report("weight 1 partition alone, MAX_WEIGHT 16", unloaded);

    flood_on = 1'b1;
    fork
      flood(1, 221);
    join_none
    repeat (2000) @(posedge clk);
    paced_commands(2, 222, loaded);
    latency_report("weight 1 partition against a flooder of weight 16", loaded);
    isolation_check("debt_victim", unloaded, loaded);
    flood_on = 1'b0;
    wait_commands(400000);
    traffic_on = 1'b0;
    wait_lookups();
  endtask

  // RESET WITH READS OUTSTANDING
  // Reset lands while the block has reads open at the long round trip.
  // A register access follows in the first cycle after reset, the rings are
  // set up and rung during init, and nothing is fetched before init ends.
  task automatic test_reset_latency();
    longint unsigned start;
    longint unsigned first_read = 0;
    longint unsigned released;
    int unsigned success_before;
    int success_code = ST_SUCCESS;
    int unsigned vrfs[$];
    start_test(5, 5);
    host_long_latency(1'b1);
    for (int p = 0; p < PARTS; p++) vrfs.push_back(230 + p);
    for (int p = 1; p < PARTS; p++) map_vrf(230 + p, p, 1'b1);
    gen.traffic_vrfs = vrfs;
    traffic_on = 1'b1;
    for (int i = 0; i < 8; i++) begin
      for (int p = 0; p < PARTS; p++) begin
        ins(p, 230 + p, FAM_V4, ip4(10, i, 0, 0), 16, 20'(i + 1), i % 3 == 2);
      end
    end
    for (int p = 0; p < PARTS; p++) doorbell(p);

    // Wait for two reads open at once, then reset
    start = cyc;
    while (u_mem.reads.size() < 2) begin
      @(posedge clk);
      if (cyc - start > 20000) finish_fail("two reads were never open at once");
    end
    repeat ($urandom_range(HOST_READ_LATENCY / 4)) @(posedge clk);
    note($sformatf("reset with %0d reads and %0d write responses open", u_mem.reads.size(),
                   u_mem.bresps.size()));
    apply_reset(3, 40);
    released = cyc;
    first_cycle_access();
    success_before = status_count[success_code];

    // Rings set up in init, and partition 0's rung, whose VRF needs no map
    reg_write(REG_MAX_WEIGHT, 1);
    for (int p = 0; p < PARTS; p++) ring_setup(p, 5, 5);
    start_pollers();
    for (int i = 0; i < 4; i++) ins(0, 230, FAM_V4, ip4(11, i, 0, 0), 16, 20'(i + 9));
    wait_init();
    for (int p = 1; p < PARTS; p++) map_vrf(230 + p, p, 1'b1);
    for (int i = 0; i < 4; i++) begin
      for (int p = 1; p < PARTS; p++) ins(p, 230 + p, FAM_V4, ip4(11, i, 0, 0), 16, 20'(i + 9));
    end
    traffic_on = 1'b1;
    wait_commands(400000);
    for (int p = 0; p < PARTS; p++) begin
      if (fetches[p].size() != 0 && (first_read == 0 || fetches[p][0].cycle < first_read)) begin
        first_read = fetches[p][0].cycle;
      end
    end
    if (first_read < released + INIT_CYCLES) begin
      fail($sformatf("first command read %0d cycles after reset, before init (%0d cycles) ended",
                     first_read - released, INIT_CYCLES));
    end else begin
      pass();
    end
    if (status_count[success_code] - success_before != 4 * PARTS) begin
      fail($sformatf("%0d commands succeeded after the reset, expected %0d",
                     status_count[success_code] - success_before, 4 * PARTS));
    end else begin
      pass();
    end
    traffic_on = 1'b0;
    sweep(vrfs, 4);
  endtask

  // DISPATCH
  initial
    forever begin
      wait (test_go == HOST_TEST_BASE + 1);
      test_host_rate();
      test_go = 0;
    end

  initial
    forever begin
      wait (test_go == HOST_TEST_BASE + 2);
      test_isolation_latency();
      test_go = 0;
    end

  initial
    forever begin
      wait (test_go == HOST_TEST_BASE + 3);
      test_axi_read_burst_error();
      test_go = 0;
    end

  initial
    forever begin
      wait (test_go == HOST_TEST_BASE + 4);
      test_debt_weight();
      test_go = 0;
    end

  initial
    forever begin
      wait (test_go == HOST_TEST_BASE + 5);
      test_debt_victim();
      test_go = 0;
    end

  initial
    forever begin
      wait (test_go == HOST_TEST_BASE + 6);
      test_reset_latency();
      test_go = 0;
    end
