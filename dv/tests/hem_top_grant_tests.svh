  // GRANT BOUND AT THE SHORTEST SCRUB PERIOD AND AT 0
  // A write of 1 to SCRUB_PERIOD is stored as 2, the shortest legal period,
  // and 0 leaves the scrubber the idle frames only. At each, with the
  // scrubber on, partitions 1 and 2 each send one command at a time, an
  // insert and then the delete of a /24 in a VRF of their own, timed from
  // doorbell to completion, and every command is held to the grant bound
  // of grant_bound_cycles below. Weights and MAX_WEIGHT keep their reset
  // value of 1.
  localparam int unsigned REG_SCRUB_PASS_FRAMES = 'h098;
  localparam int unsigned GRANT_SCRUB_VRF = 160;
  localparam int unsigned GRANT_SCRUB_CHUNK = 16;  // WALK_CHUNK.FRAMES after reset
  localparam int unsigned GRANT_SCRUB_RUN = 600000;  // cycles of the streams, per period
  localparam int unsigned GRANT_SCRUB_COMMANDS = 8;  // per partition, when all end sooner
  localparam int unsigned GRANT_SCRUB_PARTS[2] = '{1, 2};
  localparam int unsigned GRANT_SCRUB_WEIGHT = 1;
  localparam int unsigned GRANT_PERIOD_WRITTEN[2] = '{1, 0};
  localparam int unsigned GRANT_PERIOD_STORED[2] = '{2, 0};

  // Terms of the bound, as the specification gives them (Update scheduler,
  // grant bound)
  localparam int unsigned GRANT_STEP_NO_WALK = 124;  // longest step without a walk, frames
  localparam int unsigned GRANT_STEP_AFTER_WALK = 84;  // a delete's frames besides its walk
  localparam int unsigned GRANT_MAX_WEIGHT = 1;  // MAX_WEIGHT after reset
  localparam int unsigned GRANT_HOST_CYCLES = 300;  // doorbell, fetch and completion write

  bit grant_on = 1'b0;
  int grant_latency[PARTS][$];

  // C, the longest step at chunk bound B: max(B + 84, 124) frames
  function automatic int unsigned grant_step_frames(int unsigned chunk);
    int unsigned b = (chunk == 0) ? 1 : chunk;
    return (b + GRANT_STEP_AFTER_WALK > GRANT_STEP_NO_WALK) ? b + GRANT_STEP_AFTER_WALK :
        GRANT_STEP_NO_WALK;
  endfunction

  // C_N, the longest step with the scrubber's frames at SCRUB_PERIOD N
  function automatic longint unsigned grant_step_scrub_frames(int unsigned period,
                                                              int unsigned chunk);
    longint unsigned c = grant_step_frames(chunk);
    if (period == 0) return 2 * c + 1;
    if (period == 2) return 3 * c + 3;
    return 2 * c + 3;
  endfunction

  // Longest doorbell-to-completion time of a command of a partition of
  // weight w while others[] have commands. The grant comes within
  // (Q * (R + 1) + 1) * (C_N + 1) frames of eligibility, R = ceil(C_N * M / w),
  // and the partition's own step takes at most C_N frames more.
  function automatic longint unsigned grant_bound_cycles(int unsigned period,
                                                         int unsigned weight,
                                                         int unsigned others[$]);
    int unsigned n = (period == 1) ? 2 : period;  // a write of 1 is stored as 2
    longint unsigned step = grant_step_scrub_frames(n, GRANT_SCRUB_CHUNK);
    longint unsigned w = (weight == 0) ? 1 : weight;
    longint unsigned rounds = (step * GRANT_MAX_WEIGHT + w - 1) / w;
    longint unsigned q = others.size();
    longint unsigned frames = (q * (rounds + 1) + 1) * (step + 1) + step;
    return FRAME * frames + GRANT_HOST_CYCLES;
  endfunction

  task automatic grant_stream(int unsigned p, int unsigned vrf);
    int unsigned i = 0;
    while (grant_on) begin
      int unsigned done_before = cpl_latency[p].size();
      logic [KEY_W-1:0] prefix = ip4(20, p, (i / 2) % 64, 0);
      if (i % 2 == 0) submit(p, gen.make_cmd(OP_INSERT, FAM_V4, vrf, prefix, 24, 20'(i + 7)));
      else submit(p, gen.make_cmd(OP_DELETE, FAM_V4, vrf, prefix, 24, 20'h0));

      // The scrubber may hold a command off for longer than the watchdog
      // allows, and the test ends the wait itself
      while (sw_queue[p].size() != 0 || submitted[p].size() != 0) begin
        @(posedge clk);
        kick();
      end
      if (cpl_latency[p].size() > done_before) grant_latency[p].push_back(cpl_latency[p][$]);
      i++;
      repeat ($urandom_range(20)) @(posedge clk);
    end
  endtask

  task automatic scrub_grant_period(int unsigned written, int unsigned stored);
    int unsigned others[$];
    longint unsigned bound;
    longint unsigned start;
    longint unsigned waited[PARTS];
    logic     [31:0] passes;
    logic     [31:0] frames;
    logic     [31:0] corrected;
    logic     [31:0] dropped;
    bit              enough;

    foreach (GRANT_SCRUB_PARTS[i]) if (i != 0) others.push_back(GRANT_SCRUB_WEIGHT);
    bound = grant_bound_cycles(stored, GRANT_SCRUB_WEIGHT, others);
    reg_write(REG_SCRUB_PERIOD, written);
    reg_expect(REG_SCRUB_PERIOD, stored, 32'hFF, $sformatf("SCRUB_PERIOD after a write of %0d",
                                                           written));
    foreach (GRANT_SCRUB_PARTS[i]) begin
      grant_latency[GRANT_SCRUB_PARTS[i]].delete();
      waited[GRANT_SCRUB_PARTS[i]] = 0;
    end
    reg_write(REG_SCRUB_CTRL, SCRUB_ENABLE);
    note($sformatf("SCRUB_PERIOD written %0d, specified as %0d: grant bound %0d cycles (C = %0d frames, %0d other partition)",
                   written, stored, bound, grant_step_frames(GRANT_SCRUB_CHUNK), others.size()));

    // Streams until each partition has its commands or the run is over
    grant_on = 1'b1;
    foreach (GRANT_SCRUB_PARTS[i]) begin
      automatic int unsigned p = GRANT_SCRUB_PARTS[i];
      automatic int unsigned v = GRANT_SCRUB_VRF + i;
      fork
        grant_stream(p, v);
      join_none
    end
    start = cyc;
    do begin
      repeat (1000) @(posedge clk);
      enough = 1'b1;
      foreach (GRANT_SCRUB_PARTS[i]) begin
        if (grant_latency[GRANT_SCRUB_PARTS[i]].size() < GRANT_SCRUB_COMMANDS) enough = 1'b0;
      end
    end while (!enough && cyc - start < GRANT_SCRUB_RUN);
    grant_on = 1'b0;

    // A command still waiting has waited at least this long
    foreach (GRANT_SCRUB_PARTS[i]) begin
      automatic int unsigned p = GRANT_SCRUB_PARTS[i];
      if (submitted[p].size() != 0 && submitted[p][0].rung) begin
        waited[p] = cyc - submitted[p][0].doorbell_cycle;
      end
    end
    reg_read(REG_SCRUB_PASSES, passes);
    reg_read(REG_SCRUB_PASS_FRAMES, frames);
    reg_read(REG_SCRUB_CORRECTED, corrected);
    reg_read(REG_SCRUB_DROPPED, dropped);
    note($sformatf("scrubber: %0d passes, the last in %0d frames, %0d copies corrected, %0d write-backs dropped",
                   passes, frames, corrected, dropped));

    // The rest completes once the scrubber stops
    reg_write(REG_SCRUB_CTRL, 32'h0);
    wait_commands(400000);
    foreach (GRANT_SCRUB_PARTS[i]) begin
      automatic int unsigned p = GRANT_SCRUB_PARTS[i];
      automatic int values[$] = grant_latency[p];
      automatic int unsigned over = 0;
      foreach (values[k]) if (values[k] > bound) over++;
      if (waited[p] > bound) over++;
      $display("MEASURE scrub_grant: SCRUB_PERIOD %0d, partition %0d, %0d commands, longest %0d cycles, median %0d, still waiting %0d cycles at the end, bound %0d, %0d over",
               stored, p, values.size(), (values.size() != 0) ? percentile(values, 100) : 0,
               (values.size() != 0) ? percentile(values, 50) : 0, waited[p], bound, over);
      $display("TARGET scrub_grant SCRUB_PERIOD %0d partition %0d: every command within the grant bound (%s)",
               stored, p, target_text(over == 0 && values.size() != 0));
      if (values.size() == 0) begin
        fail($sformatf("SCRUB_PERIOD %0d, partition %0d: no command completed in %0d cycles",
                       stored, p, cyc - start));
      end else if (over != 0) begin
        fail($sformatf("SCRUB_PERIOD %0d, partition %0d: %0d commands past the grant bound of %0d cycles",
                       stored, p, over, bound));
      end else begin
        pass();
      end
    end
  endtask

  task automatic test_scrub_grant();
    int unsigned vrfs[$];
    start_test();
    foreach (GRANT_SCRUB_PARTS[i]) begin
      map_vrf(GRANT_SCRUB_VRF + i, GRANT_SCRUB_PARTS[i], 1'b1);
      vrfs.push_back(GRANT_SCRUB_VRF + i);
    end
    foreach (GRANT_PERIOD_WRITTEN[i]) scrub_grant_period(GRANT_PERIOD_WRITTEN[i],
                                                         GRANT_PERIOD_STORED[i]);
    quiet_sweep(vrfs, 8);
  endtask
