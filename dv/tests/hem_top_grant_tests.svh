  // GRANT BOUND WITH THE SCRUBBER FIRST IN EVERY FRAME
  // SCRUB_PERIOD is 1 and the scrubber runs over clean memories, so it has
  // a word to read in every frame. Partitions 1 and 2 each send one
  // command at a time, an insert and then the delete of a /24 in a VRF of
  // their own, timed from doorbell to completion. Weights and MAX_WEIGHT
  // keep their reset value of 1, so a step of f frames is repaid in f
  // visits and the bound's ceil(C / w) rounds need no reading of the
  // units. C is the longest step of the specification at B = 16,
  // max(B + 84, 124) frames. The specification states no allowance for the
  // frames the scrubber takes at SCRUB_PERIOD = 1, so none is added: a
  // command that misses the bound has been held off by the scrubber for
  // longer than every step of the other partition could take.
  localparam int unsigned REG_SCRUB_PASS_FRAMES = 'h098;
  localparam int unsigned GRANT_SCRUB_VRF = 160;
  localparam int unsigned GRANT_SCRUB_CHUNK = 16;  // WALK_CHUNK.FRAMES after reset
  localparam int unsigned GRANT_SCRUB_RUN = 600000;  // cycles of the streams
  localparam int unsigned GRANT_SCRUB_COMMANDS = 8;  // per partition, when all end sooner
  localparam int unsigned GRANT_HOST_CYCLES = 300;  // doorbell, fetch and completion write
  localparam int unsigned GRANT_SCRUB_PARTS[2] = '{1, 2};

  bit grant_on = 1'b0;
  int grant_latency[PARTS][$];

  function automatic int unsigned grant_step_frames(int unsigned chunk);
    int unsigned b = (chunk == 0) ? 1 : chunk;
    return (b + 84 > 124) ? b + 84 : 124;
  endfunction

  // Longest doorbell-to-completion time of one command of partition p: its
  // wait of C rounds at weight 1, each round one step and one visit of
  // every other active partition, then its own step.
  function automatic longint unsigned grant_scrub_bound(int unsigned others);
    longint unsigned c = grant_step_frames(GRANT_SCRUB_CHUNK);
    return FRAME * (c * others * (1 + c) + c) + GRANT_HOST_CYCLES;
  endfunction

  task automatic grant_stream(int unsigned p, int unsigned vrf);
    int unsigned i = 0;
    while (grant_on) begin
      int unsigned done_before = cpl_latency[p].size();
      logic [KEY_W-1:0] prefix = ip4(20, p, (i / 2) % 64, 0);
      if (i % 2 == 0) submit(p, gen.make_cmd(OP_INSERT, FAM_V4, vrf, prefix, 24, 20'(i + 7)));
      else submit(p, gen.make_cmd(OP_DELETE, FAM_V4, vrf, prefix, 24, 20'h0));

      // The scrubber may hold every command off for longer than the
      // watchdog allows, and the test ends the wait itself
      while (sw_queue[p].size() != 0 || submitted[p].size() != 0) begin
        @(posedge clk);
        kick();
      end
      if (cpl_latency[p].size() > done_before) grant_latency[p].push_back(cpl_latency[p][$]);
      i++;
      repeat ($urandom_range(20)) @(posedge clk);
    end
  endtask

  task automatic test_scrub_grant();
    longint unsigned bound = grant_scrub_bound($size(GRANT_SCRUB_PARTS) - 1);
    longint unsigned start;
    longint unsigned waited[PARTS];
    logic     [31:0] passes;
    logic     [31:0] frames;
    int unsigned     vrfs[$];
    bit              enough;

    start_test();
    foreach (GRANT_SCRUB_PARTS[i]) begin
      map_vrf(GRANT_SCRUB_VRF + i, GRANT_SCRUB_PARTS[i], 1'b1);
      vrfs.push_back(GRANT_SCRUB_VRF + i);
      grant_latency[GRANT_SCRUB_PARTS[i]].delete();
      waited[GRANT_SCRUB_PARTS[i]] = 0;
    end
    reg_write(REG_SCRUB_PERIOD, 1);
    reg_write(REG_SCRUB_CTRL, SCRUB_ENABLE);
    note($sformatf("grant bound %0d cycles (C = %0d frames, %0d other partition)", bound,
                   grant_step_frames(GRANT_SCRUB_CHUNK), $size(GRANT_SCRUB_PARTS) - 1));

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
      if (submitted[p].size() != 0 && submitted[p][0].rung) waited[p] = cyc - submitted[p][0].doorbell_cycle;
    end
    reg_read(REG_SCRUB_PASSES, passes);
    reg_read(REG_SCRUB_PASS_FRAMES, frames);
    note($sformatf("scrubber: %0d passes, the last in %0d frames", passes, frames));

    // The rest completes once the scrubber stops
    reg_write(REG_SCRUB_CTRL, 32'h0);
    wait_commands(400000);
    foreach (GRANT_SCRUB_PARTS[i]) begin
      automatic int unsigned p = GRANT_SCRUB_PARTS[i];
      automatic int values[$] = grant_latency[p];
      automatic int unsigned over = 0;
      foreach (values[k]) if (values[k] > bound) over++;
      if (waited[p] > bound) over++;
      $display("MEASURE scrub_grant: partition %0d, %0d commands, longest %0d cycles, median %0d, still waiting %0d cycles at the end, bound %0d, %0d over",
               p, values.size(), (values.size() != 0) ? percentile(values, 100) : 0,
               (values.size() != 0) ? percentile(values, 50) : 0, waited[p], bound, over);
      $display("TARGET scrub_grant partition %0d: every command within the grant bound at SCRUB_PERIOD 1 (%s)",
               p, target_text(over == 0 && values.size() != 0));
      if (values.size() == 0) fail($sformatf("partition %0d: no command completed in %0d cycles", p, cyc - start));
      else if (over != 0) fail($sformatf("partition %0d: %0d commands past the grant bound of %0d cycles", p, over, bound));
      else pass();
    end
    quiet_sweep(vrfs, 8);
  endtask
