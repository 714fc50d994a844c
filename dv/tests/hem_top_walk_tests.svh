  `include "hem_tb_walk.svh"

  // RANGE WALK TESTS
  // A covering route is rewritten over as many nodes as its range spans.
  localparam int unsigned WALK_TEST_BASE = 2000;
  localparam int unsigned REG_WALK_CHUNK = 'h0C0;
  localparam int unsigned WALK_CHUNK_RESET = 16;
  localparam int unsigned WALK_LEAF4 = 8 + 7;  // class of the IPv4 leaves
  localparam int unsigned WALK_REG_RESERVATION = 'h044;
  localparam int unsigned WALK_REG_USED = 'h04C;

  string walk_tests[$] = '{
      "walk_cover",
      "walk_nested",
      "walk_edges",
      "walk_chunk",
      "walk_reset",
      "walk_axi_error",
      "walk_grant",
      "walk_weights",
      "walk_latency",
      "walk_isolation"
  };

  // With +WALK_AT_TOP the covering routes and their populations move to the
  // top of the address space (255.0.0.0/8, ffff::/32), so that every
  // covering route ends at the all-ones address and has no boundary entry.
  bit walk_at_top = 1'b0;
  logic [7:0] walk_top = 8'h0A;
  logic [31:0] walk_top6 = 32'h2001_0DB8;

  bit stream_on[PARTS];
  int stream_latency[PARTS][$];
  int unsigned walk_weight[PARTS];

  function automatic void walk_test_defaults();
    walk_at_top = $test$plusargs("WALK_AT_TOP");
    walk_top = walk_at_top ? 8'hFF : 8'h0A;
    walk_top6 = walk_at_top ? 32'hFFFF_0000 : 32'h2001_0DB8;
    walk_traffic_on = 1'b0;
    hot_ranges.delete();
    for (int p = 0; p < PARTS; p++) begin
      stream_on[p] = 1'b0;
      stream_latency[p].delete();
      walk_weight[p] = 1;
    end
  endfunction

  // COMMANDS
  function automatic hem_cmd_t cmd4(hem_opcode_e opcode, int unsigned vrf, logic [31:0] address,
                                    int unsigned len, logic [NH_W-1:0] next_hop = '0);
    return gen.make_cmd(opcode, FAM_V4, vrf, {96'd0, address}, len, next_hop);
  endfunction

  function automatic hem_cmd_t cmd6(hem_opcode_e opcode, int unsigned vrf, logic [63:0] upper,
                                    int unsigned len, logic [NH_W-1:0] next_hop = '0);
    return gen.make_cmd(opcode, FAM_V6, vrf, {upper, 64'd0}, len, next_hop);
  endfunction

  // A command sent again gets a cookie of its own.
  bit cookie_used[longint unsigned];

  function automatic hem_cmd_t walk_submit(int unsigned p, hem_cmd_t cmd, bit ring = 1'b1);
    if (cookie_used.exists(cmd.cookie))
      cmd.cookie = gen.make_cmd(OP_INSERT, 0, 0, '0, 0, '0).cookie;
    cookie_used[cmd.cookie] = 1'b1;
    submit(p, cmd, ring);
    return cmd;
  endfunction

  function automatic void hot(hem_cmd_t cmd);
    hot_ranges.push_back('{vrf: int'(cmd.vrf), family: cmd.family,
                         prefix: to_addr(cmd.family, cmd.prefix), len: int'(cmd.len)});
  endfunction

  // Runs one command alone, then checks the table it changed and sweeps it.
  task automatic walk_step(int unsigned p, hem_cmd_t cmd, bit sweep_after = 1'b1);
    cmd = walk_submit(p, cmd);
    wait_stored(p, 400000);
    note($sformatf(
         "%s: status %0d after %0d cycles", cmd_str(cmd), last_status[p], cpl_latency[p][$]));
    check_table(int'(cmd.vrf), cmd.family);
    if (sweep_after) walk_sweep('{int'(cmd.vrf)}, 8);
  endtask

  // The walk traffic pauses, so that the sweep can drain the lanes.
  task automatic walk_sweep(int unsigned vrfs[$], int unsigned random_keys);
    bit was_on = walk_traffic_on;
    walk_traffic_on = 1'b0;
    sweep(vrfs, random_keys);
    walk_traffic_on = was_on;
  endtask

  task automatic set_chunk(int unsigned frames);
    reg_write(REG_WALK_CHUNK, frames);
    if (frames != 0) reg_expect(REG_WALK_CHUNK, frames, 32'hFF, "WALK_CHUNK");
  endtask

  task automatic set_weights(int unsigned max_weight, int unsigned weight[PARTS]);
    reg_write(REG_MAX_WEIGHT, max_weight);
    for (int p = 0; p < PARTS; p++) begin
      reg_write(preg(p, P_WEIGHT), weight[p]);
      walk_weight[p] = weight[p];
    end
  endtask

  // POPULATIONS
  // Routes spread evenly over a covering range, each starting one /24 (or
  // /48) above an even step, so that no two share an address and none
  // shares one with the covering routes of the tests. The lanes rest while
  // a population loads, because it is set-up and not under test.
  function automatic int unsigned spread_stride(int unsigned count);
    int unsigned stride = 65536 / count;
    if (stride % 2 == 1) stride--;
    return (stride < 2) ? 2 : stride;
  endfunction

  function automatic logic [31:0] spread4(logic [7:0] top, int unsigned i, int unsigned count);
    return {top, 24'd0} + 32'((i * spread_stride(count) + 1) * 256);
  endfunction

  function automatic logic [63:0] spread6(logic [31:0] top, int unsigned i, int unsigned count);
    return {top, 16'(i * spread_stride(count) + 1), 16'd0};
  endfunction

  task automatic keep_below(int unsigned p, int unsigned limit);
    while (outstanding(p) > limit) @(posedge clk);
  endtask

  task automatic populate4(int unsigned p, int unsigned vrf, logic [7:0] top, int unsigned count);
    bit lookups_were_on = walk_traffic_on;
    walk_traffic_on = 1'b0;
    for (int unsigned i = 0; i < count; i++) begin
      void'(walk_submit(
          p, cmd4(OP_INSERT, vrf, spread4(top, i, count), 24, 20'(i + 1)), i % 16 == 15
      ));
      keep_below(p, 100);
    end
    doorbell(p);
    wait_partition(p, 2000000);
    walk_traffic_on = lookups_were_on;
  endtask

  task automatic populate6(int unsigned p, int unsigned vrf, logic [31:0] top, int unsigned count);
    bit lookups_were_on = walk_traffic_on;
    walk_traffic_on = 1'b0;
    for (int unsigned i = 0; i < count; i++) begin
      void'(walk_submit(
          p, cmd6(OP_INSERT, vrf, spread6(top, i, count), 48, 20'(i + 1)), i % 16 == 15
      ));
      keep_below(p, 100);
    end
    doorbell(p);
    wait_partition(p, 2000000);
    walk_traffic_on = lookups_were_on;
  endtask

  // TIMED STREAM
  // One command at a time, an insert and then the delete of a /24 in the
  // partition's own VRF, each timed from doorbell to completion.
  task automatic timed_stream(int unsigned p, int unsigned vrf);
    int unsigned i = 0;
    while (stream_on[p]) begin
      int unsigned done_before = cpl_latency[p].size();
      logic [31:0] address = 32'h1400_0000 + 32'((i / 2) % 64) * 256;
      if (i % 2 == 0) begin
        void'(walk_submit(p, cmd4(OP_INSERT, vrf, address, 24, 20'(i + 7))));
      end else begin
        void'(walk_submit(p, cmd4(OP_DELETE, vrf, address, 24)));
      end
      wait_stored(p, 1000000);
      if (cpl_latency[p].size() > done_before) stream_latency[p].push_back(cpl_latency[p][$]);
      i++;
      repeat ($urandom_range(20)) @(posedge clk);
    end
  endtask

  // Every command of the stream finished within the grant bound.
  function automatic void check_stream(int unsigned p, int unsigned chunk, bit active[PARTS],
                                       string when);
    int unsigned limit = grant_limit(p, chunk, walk_weight, active);
    int unsigned over = 0;
    int values[$] = stream_latency[p];
    foreach (values[i]) begin
      if (values[i] > limit) begin
        if (over == 0) begin
          fail($sformatf(
               "%s: partition %0d command %0d took %0d cycles, the grant bound gives %0d",
               when,
               p,
               i,
               values[i],
               limit
               ));
        end
        over++;
      end else begin
        pass();
      end
    end
    $display("MEASURE %s: partition %0d, %0d commands, longest %0d cycles, bound %0d, %0d over",
             when, p, values.size(), percentile(values, 100), limit, over);
  endfunction

  // Runs a batch of commands on partition p while the listed partitions
  // run timed streams, and returns the doorbell-to-completion time of the
  // batch.
  task automatic batch_with_streams(int unsigned p, hem_cmd_t batch[$], int unsigned streams[$],
                                    int unsigned stream_vrfs[$], output int unsigned cycles);
    longint unsigned start;
    foreach (streams[i]) begin
      stream_latency[streams[i]].delete();
      stream_on[streams[i]] = 1'b1;
    end
    foreach (streams[i]) begin
      automatic int unsigned q = streams[i];
      automatic int unsigned v = stream_vrfs[i];
      fork
        timed_stream(q, v);
      join_none
    end
    repeat (40) @(posedge clk);
    start = cyc;
    foreach (batch[i]) void'(walk_submit(p, batch[i], i == batch.size() - 1));
    wait_stored(p, 2000000);
    cycles = int'(cyc - start);
    foreach (streams[i]) stream_on[streams[i]] = 1'b0;
    foreach (streams[i]) wait_stored(streams[i], 1000000);
    repeat (30) @(posedge clk);
  endtask

  // COVERING ROUTE OVER A POPULATED RANGE
  task automatic test_walk_cover();
    int unsigned count = 1000;
    int unsigned vrf = 60;
    hem_cmd_t covering;
    void'($value$plusargs("WALK_ROUTES=%d", count));
    start_test(8, 8);
    map_vrf(vrf, 1, 1'b1);
    gen.traffic_vrfs = '{vrf};
    covering = cmd4(OP_INSERT, vrf, {walk_top, 24'h00_0000}, 8, 20'h0A008);
    hot(covering);
    walk_traffic_on = 1'b1;
    populate4(1, vrf, walk_top, count);
    check_table(vrf, FAM_V4);
    note($sformatf("%0d routes under %0d.0.0.0/8", count, walk_top));

    walk_step(1, covering);
    if (last_status[1] == ST_SUCCESS)
      expect_model(vrf, FAM_V4, {walk_top, 24'h00_0000}, RSP_HIT, 8, 20'h0A008);
    covering.next_hop = 20'h0B008;
    walk_step(1, covering);
    covering.opcode = OP_DELETE;
    walk_step(1, covering);
    if (last_status[1] == ST_SUCCESS)
      expect_model(vrf, FAM_V4, {walk_top, 24'h00_0000}, RSP_MISS, 0, 20'h0);
    covering.opcode   = OP_INSERT;
    covering.next_hop = 20'h0C008;
    walk_step(1, covering);
    walk_traffic_on = 1'b0;
  endtask

  // NESTED COVERING ROUTES IN EVERY ORDER
  // Three nested routes per family, two sharing a start and two sharing an
  // end. Each order of inserts is paired with one order of deletes, so that
  // all six of each are run.
  task automatic nested_orders(int unsigned vrf, hem_cmd_t covers[3]);
    int unsigned orders[6][3] = '{
        '{0, 1, 2},
        '{0, 2, 1},
        '{1, 0, 2},
        '{1, 2, 0},
        '{2, 0, 1},
        '{2, 1, 0}
    };
    foreach (covers[i]) hot(covers[i]);
    for (int k = 0; k < 6; k++) begin
      for (int i = 0; i < 3; i++) begin
        hem_cmd_t cmd = covers[orders[k][i]];
        cmd.opcode   = OP_INSERT;
        cmd.next_hop = 20'(k * 16 + orders[k][i] + 1);
        walk_step(1, cmd, 1'b0);
      end
      walk_sweep('{vrf}, 8);
      for (int i = 0; i < 3; i++) begin
        hem_cmd_t cmd = covers[orders[(k+3)%6][i]];
        cmd.opcode = OP_DELETE;
        walk_step(1, cmd, 1'b0);
      end
      walk_sweep('{vrf}, 8);
    end
  endtask

  task automatic test_walk_nested();
    int unsigned count = 150;
    hem_cmd_t covers[3];
    void'($value$plusargs("WALK_ROUTES=%d", count));
    start_test(8, 8);
    map_vrf(61, 1, 1'b1);
    map_vrf(62, 1, 1'b1);
    gen.traffic_vrfs = '{61, 62};
    walk_traffic_on  = 1'b1;
    populate4(1, 61, walk_top, count);
    populate6(1, 62, walk_top6, count);
    check_table(61, FAM_V4);
    check_table(62, FAM_V6);

    if (walk_at_top) begin
      covers[0] = cmd4(OP_INSERT, 61, 32'h8000_0000, 1);
      covers[1] = cmd4(OP_INSERT, 61, 32'hFF00_0000, 8);
      covers[2] = cmd4(OP_INSERT, 61, 32'hFFC0_0000, 10);
    end else begin
      covers[0] = cmd4(OP_INSERT, 61, 32'h0A00_0000, 8);
      covers[1] = cmd4(OP_INSERT, 61, 32'h0A00_0000, 10);
      covers[2] = cmd4(OP_INSERT, 61, 32'h0A20_0000, 11);
    end
    nested_orders(61, covers);
    if (walk_at_top) begin
      covers[0] = cmd6(OP_INSERT, 62, 64'h8000_0000_0000_0000, 1);
      covers[1] = cmd6(OP_INSERT, 62, 64'hFFF0_0000_0000_0000, 12);
      covers[2] = cmd6(OP_INSERT, 62, 64'hFFFF_0000_0000_0000, 16);
    end else begin
      covers[0] = cmd6(OP_INSERT, 62, 64'h2001_0DB8_0000_0000, 32);
      covers[1] = cmd6(OP_INSERT, 62, 64'h2001_0DB8_0000_0000, 34);
      covers[2] = cmd6(OP_INSERT, 62, 64'h2001_0DB8_2000_0000, 35);
    end
    nested_orders(62, covers);
    walk_traffic_on = 1'b0;
  endtask

  // RANGES AT THE TOP OF THE SPACE AND ADJACENT RANGES
  task automatic edge_sequence(int unsigned p, hem_cmd_t steps[$]);
    foreach (steps[i]) hot(steps[i]);
    foreach (steps[i]) walk_step(p, steps[i]);
  endtask

  task automatic test_walk_edges();
    int unsigned count = 100;
    hem_cmd_t steps[$];
    void'($value$plusargs("WALK_ROUTES=%d", count));
    start_test(8, 8);
    for (int v = 70; v < 74; v++) map_vrf(v, 1, 1'b1);
    gen.traffic_vrfs = '{70, 71, 72, 73};
    walk_traffic_on  = 1'b1;

    // IPv4 ranges that end at 255.255.255.255, over routes near the top
    populate4(1, 70, 8'hFF, count);
    walk_step(1, cmd4(OP_INSERT, 70, 32'hFFFF_FFFF, 32, 20'hFF032), 1'b0);
    steps = '{
        cmd4(OP_INSERT, 70, 32'hFF00_0000, 8, 20'hFF008),
        cmd4(OP_INSERT, 70, 32'h8000_0000, 1, 20'hFF001),
        cmd4(OP_INSERT, 70, 32'hF000_0000, 4, 20'hFF004),
        cmd4(OP_INSERT, 70, 32'hF000_0000, 4, 20'hFF104),
        cmd4(OP_DELETE, 70, 32'h8000_0000, 1),
        cmd4(OP_DELETE, 70, 32'hFF00_0000, 8),
        cmd4(OP_INSERT, 70, 32'h8000_0000, 1, 20'hFF201),
        cmd4(OP_DELETE, 70, 32'hF000_0000, 4),
        cmd4(OP_DELETE, 70, 32'hFFFF_FFFF, 32),
        cmd4(OP_DELETE, 70, 32'h8000_0000, 1)
    };
    edge_sequence(1, steps);

    // IPv4 adjacent ranges: the two halves of 10/8 meet, and 10/8 ends
    // where 11/8 starts
    populate4(1, 71, 8'h0A, count);
    for (int i = 0; i < 20; i++) begin
      void'(walk_submit(1, cmd4(OP_INSERT, 71, spread4(8'h0B, i, 20), 24, 20'(i + 500))));
    end
    wait_partition(1, 400000);
    steps = '{
        cmd4(OP_INSERT, 71, 32'h0A00_0000, 9, 20'hA0009),
        cmd4(OP_INSERT, 71, 32'h0A80_0000, 9, 20'hA8009),
        cmd4(OP_INSERT, 71, 32'h0A00_0000, 8, 20'hA0008),
        cmd4(OP_INSERT, 71, 32'h0B00_0000, 8, 20'hB0008),
        cmd4(OP_INSERT, 71, 32'h0A00_0000, 8, 20'hA1008),
        cmd4(OP_INSERT, 71, 32'h0A80_0000, 9, 20'hA9009),
        cmd4(OP_DELETE, 71, 32'h0A00_0000, 8),
        cmd4(OP_DELETE, 71, 32'h0A00_0000, 9),
        cmd4(OP_INSERT, 71, 32'h0A00_0000, 8, 20'hA2008),
        cmd4(OP_DELETE, 71, 32'h0A80_0000, 9),
        cmd4(OP_DELETE, 71, 32'h0B00_0000, 8),
        cmd4(OP_DELETE, 71, 32'h0A00_0000, 8)
    };
    edge_sequence(1, steps);

    // IPv6 ranges that end at the top of the tree key space
    populate6(1, 72, 32'hFFFF_0000, count);
    walk_step(1, cmd6(OP_INSERT, 72, 64'hFFFF_FFFF_FFFF_FFFF, 64, 20'h6F064), 1'b0);
    steps = '{
        cmd6(OP_INSERT, 72, 64'hFFFF_0000_0000_0000, 16, 20'h6F016),
        cmd6(OP_INSERT, 72, 64'h8000_0000_0000_0000, 1, 20'h6F001),
        cmd6(OP_INSERT, 72, 64'hFFF0_0000_0000_0000, 12, 20'h6F012),
        cmd6(OP_INSERT, 72, 64'hFFF0_0000_0000_0000, 12, 20'h6F112),
        cmd6(OP_DELETE, 72, 64'hFFFF_0000_0000_0000, 16),
        cmd6(OP_DELETE, 72, 64'h8000_0000_0000_0000, 1),
        cmd6(OP_DELETE, 72, 64'hFFFF_FFFF_FFFF_FFFF, 64),
        cmd6(OP_DELETE, 72, 64'hFFF0_0000_0000_0000, 12)
    };
    edge_sequence(1, steps);

    // IPv6 adjacent halves of a /32 and the /32 over them
    populate6(1, 73, 32'h2001_0DB8, count);
    steps = '{
        cmd6(OP_INSERT, 73, 64'h2001_0DB8_0000_0000, 33, 20'h60033),
        cmd6(OP_INSERT, 73, 64'h2001_0DB8_8000_0000, 33, 20'h68033),
        cmd6(OP_INSERT, 73, 64'h2001_0DB8_0000_0000, 32, 20'h60032),
        cmd6(OP_INSERT, 73, 64'h2001_0DB8_0000_0000, 32, 20'h61032),
        cmd6(OP_DELETE, 73, 64'h2001_0DB8_8000_0000, 33),
        cmd6(OP_DELETE, 73, 64'h2001_0DB8_0000_0000, 32),
        cmd6(OP_DELETE, 73, 64'h2001_0DB8_0000_0000, 33)
    };
    edge_sequence(1, steps);
    walk_traffic_on = 1'b0;
  endtask

  // SUSPENSION
  // Walks much longer than B frames run while two other partitions send
  // timed commands. A command queued behind a walk of its own partition
  // waits for it: completions come in ring order and the table ends as the
  // model has it.
  task automatic test_walk_chunk();
    int unsigned count = 150;
    int unsigned chunks[5] = '{1, 0, 3, 255, 16};
    int unsigned vrf = 75;
    bit active[PARTS];
    void'($value$plusargs("WALK_ROUTES=%d", count));
    start_test(8, 8);
    reg_expect(REG_WALK_CHUNK, WALK_CHUNK_RESET, 32'hFF, "WALK_CHUNK after reset");
    map_vrf(vrf, 1, 1'b1);
    map_vrf(76, 2, 1'b1);
    map_vrf(77, 3, 1'b1);
    gen.traffic_vrfs = '{vrf, 76, 77};
    hot(cmd4(OP_INSERT, vrf, {walk_top, 24'h00_0000}, 8));
    walk_traffic_on = 1'b1;
    populate4(1, vrf, walk_top, count);
    active = '{1'b0, 1'b1, 1'b1, 1'b1};

    foreach (chunks[k]) begin
      hem_cmd_t batch[$];
      int unsigned cycles;
      set_chunk(chunks[k]);
      batch = '{
          cmd4(OP_INSERT, vrf, {walk_top, 24'h00_0000}, 8, 20'(k + 1)),
          cmd4(OP_INSERT, vrf, {walk_top, 24'hC0_0000}, 10, 20'(k + 100)),
          cmd4(OP_DELETE, vrf, {walk_top, 24'h00_0000}, 8)
      };
      batch_with_streams(1, batch, '{2, 3}, '{76, 77}, cycles);
      $display(
          "MEASURE walk chunk %0d: insert, insert behind it and delete of the cover in %0d cycles",
          chunks[k], cycles);
      check_stream(2, chunks[k], active, $sformatf("B = %0d", chunks[k]));
      check_stream(3, chunks[k], active, $sformatf("B = %0d", chunks[k]));
      check_table(vrf, FAM_V4);
      walk_step(1, cmd4(OP_DELETE, vrf, {walk_top, 24'hC0_0000}, 10));
    end
    walk_traffic_on = 1'b0;
  endtask

  // RESET IN MID-WALK
  task automatic test_walk_reset();
    int unsigned count = 500;
    int unsigned vrf = 83;
    hem_cmd_t covering = cmd4(OP_INSERT, vrf, {walk_top, 24'h00_0000}, 8, 20'h0A008);
    hem_req_t old_keys[2][$];
    int unsigned lane = 0;
    void'($value$plusargs("WALK_ROUTES=%d", count));
    start_test(8, 8);
    map_vrf(vrf, 1, 1'b1);
    gen.traffic_vrfs = '{vrf};
    hot(covering);
    walk_traffic_on = 1'b1;
    populate4(1, vrf, walk_top, count);
    set_chunk(1);
    void'(walk_submit(1, covering));
    while (submitted[1].size() == 0 || !submitted[1][0].read_ok) @(posedge clk);
    repeat ($urandom_range(200, 3000)) @(posedge clk);
    if (submitted[1].size() == 0) note("the walk completed before the reset");

    // Keys of the old table, sent after init
    for (int unsigned i = 0; i < count; i += 7) begin
      addr_t keys[$];
      gen.route_keys(FAM_V4, {spread4(walk_top, i, count), 96'd0}, 24, keys);
      foreach (keys[k]) begin
        old_keys[lane].push_back(gen.make_req(lane, vrf, FAM_V4, keys[k]));
        lane = 1 - lane;
      end
    end
    note("reset in mid-walk");
    walk_traffic_on = 1'b0;
    apply_reset(3, 0);
    tree_view_clear();
    wait_init();
    reg_expect(REG_WALK_CHUNK, WALK_CHUNK_RESET, 32'hFF, "WALK_CHUNK after the reset");
    for (int l = 0; l < LANES; l++) begin
      hem_req_t requests[$] = old_keys[l];
      foreach (requests[i]) lane_q[l].push_back(requests[i]);
    end
    wait_lookups();
    walk_sweep('{vrf}, 64);

    // A new load works
    reg_write(REG_MAX_WEIGHT, 1);
    for (int p = 0; p < PARTS; p++) ring_setup(p, 8, 8);
    start_pollers();
    map_vrf(vrf, 1, 1'b1);
    walk_traffic_on = 1'b1;
    populate4(1, vrf, walk_top, count / 2);
    check_table(vrf, FAM_V4);
    walk_step(1, covering);
    covering.opcode = OP_DELETE;
    walk_step(1, covering);
    walk_traffic_on = 1'b0;
    check_words("after the load that followed the reset");
  endtask

  // AXI READ ERROR WHILE A WALK IS SUSPENDED
  // The fetch of the command behind the walk fails. The walk was fetched
  // before the error, so it runs to its end and its completion is written
  // while the ring is stopped. After the restart the failed command is
  // fetched again and runs once.
  task automatic test_walk_axi_error();
    int unsigned count = 500;
    int unsigned vrf = 84;
    logic [31:0] data;
    longint unsigned start;
    hem_cmd_t covering = cmd4(OP_INSERT, vrf, {walk_top, 24'h00_0000}, 8, 20'h0A008);
    void'($value$plusargs("WALK_ROUTES=%d", count));
    start_test(4, 4);
    map_vrf(vrf, 1, 1'b1);
    map_vrf(85, 2, 1'b1);
    gen.traffic_vrfs = '{vrf, 85};
    hot(covering);
    walk_traffic_on = 1'b1;
    populate4(1, vrf, walk_top, count);
    set_chunk(1);
    stream_on[2] = 1'b1;
    fork
      timed_stream(2, 85);
    join_none

    covering = walk_submit(1, covering);
    while (submitted[1].size() == 0 || !submitted[1][0].read_ok) @(posedge clk);
    repeat (200) @(posedge clk);
    if (submitted[1].size() == 0)
      fail("the walk completed within 200 cycles of its fetch at B = 1");
    u_mem.arm_read_error(cmd_base[1], cmd_base[1] + 64'(32 * cmd_size[1]), 0);
    void'(walk_submit(1, cmd4(OP_INSERT, vrf, {walk_top, 24'hC0_0000}, 10, 20'h0A010)));
    void'(walk_submit(1, cmd4(OP_DELETE, vrf, {walk_top, 24'h00_0000}, 8)));

    start = cyc;
    do begin
      reg_read(REG_RING_STOPPED, data);
      kick();
      if (cyc - start > 100000) finish_fail("RING_STOPPED bit 1 never set");
    end while (!data[1]);
    if (submitted[1].size() == 0 || submitted[1][0].cmd.cookie != covering.cookie) begin
      note("the walk had completed before the read error");
    end
    start = cyc;
    while (submitted[1].size() != 0 && submitted[1][0].cmd.cookie == covering.cookie) begin
      @(posedge clk);
      if (cyc - start > 400000) begin
        fail("the walk fetched before the read error has no completion while the ring is stopped");
        break;
      end
    end
    reg_expect(preg(1, P_STATUS), 32'h5, 32'h7, "partition 1 STATUS (STOPPED, SLVERR)");
    if (submitted[1].size() != 2) begin
      fail($sformatf(
           "partition 1: %0d commands left after the read error, expected 2", submitted[1].size()));
    end else begin
      reg_expect(preg(1, P_CMD_CONS), submitted[1][0].index, 32'hFFFF, "partition 1 CMD_CONS");
    end
    check_table(vrf, FAM_V4);

    reg_write(REG_IRQ_STATUS, IRQ_RING_ERROR);
    reg_write(preg(1, P_CTRL), CTRL_ENABLE | CTRL_RESTART);
    wait_partition(1, 400000);
    stream_on[2] = 1'b0;
    wait_partition(2, 400000);
    check_table(vrf, FAM_V4);
    walk_traffic_on = 1'b0;
    walk_sweep('{vrf}, 16);
  endtask

  // GRANT BOUND UNDER A WALK THAT WRITES ALMOST NOTHING
  // 10.0.0.0/8 over the two /9 halves and the /24s: only the two /9 start
  // entries take a new covering route, yet the walk visits every leaf.
  task automatic test_walk_grant();
    int unsigned count = 2000;
    int unsigned chunks[2] = '{WALK_CHUNK_RESET, 4};
    int unsigned vrf = 78;
    bit active[PARTS] = '{1'b0, 1'b1, 1'b1, 1'b0};
    void'($value$plusargs("WALK_ROUTES=%d", count));
    start_test(8, 8);
    map_vrf(vrf, 1, 1'b1);
    map_vrf(79, 2, 1'b1);
    gen.traffic_vrfs = '{vrf, 79};
    hot(cmd4(OP_INSERT, vrf, {walk_top, 24'h00_0000}, 8));
    walk_traffic_on = 1'b1;
    walk_step(1, cmd4(OP_INSERT, vrf, {walk_top, 24'h00_0000}, 9, 20'hA0009), 1'b0);
    walk_step(1, cmd4(OP_INSERT, vrf, {walk_top, 24'h80_0000}, 9, 20'hA8009), 1'b0);
    populate4(1, vrf, walk_top, count);
    check_table(vrf, FAM_V4);

    foreach (chunks[k]) begin
      int unsigned cycles;
      set_chunk(chunks[k]);
      for (int d = 0; d < ((k == 0) ? 2 : 1); d++) begin
        hem_opcode_e opcode = (d != 0) ? OP_DELETE : OP_INSERT;
        hem_cmd_t covering = cmd4(opcode, vrf, {walk_top, 24'h00_0000}, 8, 20'(k + 8));
        string what = $sformatf(
            "B = %0d, %s of %0d.0.0.0/8 over %0d routes",
            chunks[k],
            (d != 0) ? "delete" : "insert",
            walk_top,
            count + 2
        );
        batch_with_streams(1, '{covering}, '{2}, '{79}, cycles);
        $display("MEASURE %s: walk in %0d cycles, %0d commands of partition 2 meanwhile", what,
                 cycles, stream_latency[2].size());
        check_stream(2, chunks[k], active, what);
        check_table(vrf, FAM_V4);
      end
    end
    walk_traffic_on = 1'b0;
    walk_sweep('{vrf}, 16);
  endtask

  // EXTREME WEIGHTS
  // A partition walking back and forth at one end of the weight range, a
  // partition sending timed commands at the other.
  task automatic test_walk_weights();
    int unsigned count = 600;
    int unsigned vrf = 80;
    bit active[PARTS] = '{1'b0, 1'b1, 1'b1, 1'b0};
    int unsigned weights[2][PARTS] = '{'{1, 255, 1, 1}, '{1, 1, 255, 1}};
    void'($value$plusargs("WALK_ROUTES=%d", count));
    start_test(8, 8);
    map_vrf(vrf, 1, 1'b1);
    map_vrf(81, 2, 1'b1);
    gen.traffic_vrfs = '{vrf, 81};
    hot(cmd4(OP_INSERT, vrf, {walk_top, 24'h00_0000}, 8));
    walk_traffic_on = 1'b1;
    populate4(1, vrf, walk_top, count);

    foreach (weights[k]) begin
      hem_cmd_t batch[$];
      int unsigned cycles;
      string what = $sformatf("weights %0d and %0d", weights[k][1], weights[k][2]);
      set_weights(255, weights[k]);
      for (int i = 0; i < 4; i++) begin
        batch.push_back(cmd4(OP_INSERT, vrf, {walk_top, 24'h00_0000}, 8, 20'(16 * k + i + 1)));
        batch.push_back(cmd4(OP_DELETE, vrf, {walk_top, 24'h00_0000}, 8));
      end
      batch_with_streams(1, batch, '{2}, '{81}, cycles);
      $display("MEASURE %s: eight walks in %0d cycles, %0d commands of partition 2 meanwhile",
               what, cycles, stream_latency[2].size());
      check_stream(2, WALK_CHUNK_RESET, active, what);
      check_table(vrf, FAM_V4);
    end
    walk_traffic_on = 1'b0;
  endtask

  // UPDATE LATENCY OF COVERING ROUTES
  // A random table per family, then covering routes of random table routes
  // inserted and deleted one at a time. A missed target fails the test.
  bit walk_taken[2][route_key_t];

  function automatic hem_cmd_t random_table_insert(int unsigned vrf, logic family);
    forever begin
      int unsigned len = gen.random_len(family);
      addr_t       prefix = gen.random_address(family) & len_mask(len);
      route_key_t  key = {LEN_W'(len), prefix};
      if (walk_taken[family].exists(key)) continue;
      walk_taken[family][key] = 1'b1;
      return gen.make_cmd(OP_INSERT, family, vrf, to_key(family, prefix, '0), len, 20'($urandom));
    end
  endfunction

  // A covering route of a random table route, one to eight bits shorter,
  // drawn again while the table holds a route of that length there.
  function automatic hem_cmd_t random_cover(int unsigned vrf, logic family);
    hem_ref_table t = model.get_table(vrf, family);
    for (int attempt = 0; attempt < 400; attempt++) begin
      route_key_t  key = t.pick();
      int unsigned len = int'(key[LEN_W+127:128]);
      int unsigned shorter;
      if (len < 2) continue;
      shorter = $urandom_range(len - 1, (len > 9) ? len - 8 : 1);
      if (t.routes.exists(t.key_of(key[127:0], shorter))) continue;
      return gen.make_cmd(OP_INSERT, family, vrf,
                          to_key(family, key[127:0] & len_mask(shorter), '0), shorter,
                          20'($urandom));
    end
    fail($sformatf("vrf %0d: no covering route drawn in 400 attempts", vrf));
    return '0;
  endfunction

  task automatic test_walk_latency();
    int unsigned count = 1000;
    int unsigned measured = 100;
    int unsigned vrf = 82;
    void'($value$plusargs("WALK_ROUTES=%d", count));
    void'($value$plusargs("MEASURED=%d", measured));
    start_test(8, 8);
    map_vrf(vrf, 1, 1'b1);
    gen.traffic_vrfs = '{vrf};
    for (int f = 0; f < 2; f++) walk_taken[f].delete();
    for (int unsigned i = 0; i < count; i++) begin
      for (int f = 0; f < 2; f++) begin
        void'(walk_submit(1, random_table_insert(vrf, 1'(f)), i % 8 == 7));
      end
      keep_below(1, 100);
    end
    doorbell(1);
    wait_partition(1, 2000000);
    check_table(vrf, FAM_V4);
    check_table(vrf, FAM_V6);

    insert_latency.delete();
    delete_latency.delete();
    insert_engine.delete();
    delete_engine.delete();
    traffic_on = 1'b1;
    for (int unsigned i = 0; i < measured; i++) begin
      logic family = 1'(i % 2);
      hem_cmd_t covering = random_cover(vrf, family);
      covering = walk_submit(1, covering);
      wait_stored(1, 400000);
      repeat ($urandom_range(20)) @(posedge clk);
      covering.opcode = OP_DELETE;
      void'(walk_submit(1, covering));
      wait_stored(1, 400000);
      repeat ($urandom_range(20)) @(posedge clk);
      if (i % 16 == 15) check_table(vrf, family);
    end
    traffic_on = 1'b0;
    wait_lookups();
    check_table(vrf, FAM_V4);
    check_table(vrf, FAM_V6);
    walk_sweep('{vrf}, 16);
    $display("LATENCY of covering routes on a random table of %0d routes per family", count);
    latency_report("covering insert, doorbell to completion", insert_latency, 100);
    latency_report("covering delete, doorbell to completion", delete_latency, 100);
    latency_check("covering insert, doorbell to completion", insert_latency);
    latency_check("covering delete, doorbell to completion", delete_latency);
    latency_check("covering insert, command read to completion", insert_engine);
    latency_check("covering delete, command read to completion", delete_engine);
  endtask

  // ISOLATION UNDER A FLOOD OF WALKS AND SPLITS
  // Partition 1 keeps its ring full with covering inserts and deletes and
  // inserts that split leaves, at equal weight with partition 2, which
  // sends one command at a time and allocates its whole leaf reservation
  // while only a few words of the pool are left to the flood.
  bit walk_flood_on = 1'b0;
  localparam int unsigned VICTIM_RESERVED = 16;
  localparam int unsigned VICTIM_POOL = 8;

  task automatic walk_flood(int unsigned p, int unsigned vrf);
    int unsigned i = 0;
    while (walk_flood_on) begin
      while (outstanding(p) >= 12 && walk_flood_on) @(posedge clk);
      void'(walk_submit(p, cmd4(OP_INSERT, vrf, {walk_top, 24'h00_0000}, 8, 20'(i + 1)), 1'b0));
      for (int k = 0; k < 4; k++) begin
        void'(walk_submit(
              p, cmd4(OP_INSERT, vrf, 32'h1E00_0000 + 32'((4 * i + k) * 256), 24, 20'(k)), 1'b0));
      end
      void'(walk_submit(p, cmd4(OP_DELETE, vrf, {walk_top, 24'h00_0000}, 8), 1'b1));
      i++;
    end
  endtask

  // New VRFs first, each taking one leaf word, then inserts and deletes in
  // a leaf with room.
  task automatic victim_round(int unsigned p, int unsigned vrf_base, ref int latency[$]);
    latency.delete();
    for (int i = 0; i < 30; i++) begin
      int unsigned done_before = cpl_latency[p].size();
      if (i < VICTIM_RESERVED) begin
        void'(walk_submit(p, cmd4(OP_INSERT, vrf_base + i, 32'h2800_0000, 16, 20'(i + 1))));
      end else if (i % 2 == 0) begin
        void'(walk_submit(p, cmd4(OP_INSERT, vrf_base, 32'h2900_0000 + 32'(i * 256), 24, 20'(i))));
      end else begin
        void'(walk_submit(p, cmd4(OP_DELETE, vrf_base, 32'h2900_0000 + 32'((i - 1) * 256), 24)));
      end
      wait_stored(p, 1000000);
      if (cpl_latency[p].size() > done_before) latency.push_back(cpl_latency[p][$]);
      repeat ($urandom_range(20)) @(posedge clk);
    end
  endtask

  task automatic test_walk_isolation();
    int unloaded[$];
    int loaded[$];
    int unsigned vrf = 86;
    int unsigned used[PARTS];
    int unsigned held;
    int unsigned reserved;
    int unsigned weights[PARTS] = '{1, 16, 16, 1};
    start_test(8, 8);
    map_vrf(vrf, 1, 1'b1);
    for (int v = 0; v < 2 * VICTIM_RESERVED; v++) map_vrf(100 + v, 2, 1'b1);
    gen.traffic_vrfs = '{vrf, 100, 116};
    hot(cmd4(OP_INSERT, vrf, {walk_top, 24'h00_0000}, 8));
    walk_traffic_on = 1'b1;
    populate4(1, vrf, walk_top, 300);
    set_weights(16, weights);

    victim_round(2, 100, unloaded);
    latency_report("victim alone, weights 16 and 16", unloaded);

    // The victim reserves as many leaf words again as it holds, and an idle
    // partition takes all but a few words of the pool
    for (int p = 0; p < PARTS; p++) acct_read(p, WALK_LEAF4, WALK_REG_USED, used[p]);
    held = used[2];
    reserved = held + VICTIM_RESERVED;
    acct_write(2, WALK_LEAF4, WALK_REG_RESERVATION, reserved, 1'b0);
    acct_write(3, WALK_LEAF4, WALK_REG_RESERVATION, depth(CFG, FAM_V4, CFG.stages - 1
               ) - RESERVE_WORDS - used[0] - used[1] - used[3] - reserved - VICTIM_POOL, 1'b0);
    model.refusal_allowed = 1'b1;

    walk_flood_on = 1'b1;
    fork
      walk_flood(1, vrf);
    join_none
    repeat (500) @(posedge clk);
    measure_start();
    victim_round(2, 100 + VICTIM_RESERVED, loaded);
    void'(measure_stop("full rate under a flood of walks and splits"));
    lookup_targets("full rate under a flood of walks and splits");
    latency_report("victim under a flood of walks and splits, weights 16 and 16", loaded);
    isolation_check("isolation with walks", unloaded, loaded);
    walk_flood_on = 1'b0;
    doorbell(1);
    wait_commands(2000000);
    foreach (model.refused_cmds[i]) begin
      if (model.refused_cmds[i].vrf >= 100) begin
        fail($sformatf(
             "victim command refused with status %0d under the flood: %s",
             model.refused_status[i],
             cmd_str(
                 model.refused_cmds[i]
             )
             ));
      end
    end
    note($sformatf("flood commands refused for space: %0d", model.refused_cmds.size()));
    acct_read(2, WALK_LEAF4, WALK_REG_USED, used[2]);
    if (used[2] != reserved) begin
      fail($sformatf(
           "partition 2 holds %0d IPv4 leaf words after its round, expected %0d", used[2], reserved
           ));
    end else begin
      pass();
    end
    walk_traffic_on = 1'b0;
    check_table(vrf, FAM_V4);
    walk_sweep('{vrf, 100, 116}, 8);
  endtask

  // DISPATCH
  initial
    forever begin
      wait (test_go == WALK_TEST_BASE + 1);
      test_walk_cover();
      test_go = 0;
    end

  initial
    forever begin
      wait (test_go == WALK_TEST_BASE + 2);
      test_walk_nested();
      test_go = 0;
    end

  initial
    forever begin
      wait (test_go == WALK_TEST_BASE + 3);
      test_walk_edges();
      test_go = 0;
    end

  initial
    forever begin
      wait (test_go == WALK_TEST_BASE + 4);
      test_walk_chunk();
      test_go = 0;
    end

  initial
    forever begin
      wait (test_go == WALK_TEST_BASE + 5);
      test_walk_reset();
      test_go = 0;
    end

  initial
    forever begin
      wait (test_go == WALK_TEST_BASE + 6);
      test_walk_axi_error();
      test_go = 0;
    end

  initial
    forever begin
      wait (test_go == WALK_TEST_BASE + 7);
      test_walk_grant();
      test_go = 0;
    end

  initial
    forever begin
      wait (test_go == WALK_TEST_BASE + 8);
      test_walk_weights();
      test_go = 0;
    end

  initial
    forever begin
      wait (test_go == WALK_TEST_BASE + 9);
      test_walk_latency();
      test_go = 0;
    end

  initial
    forever begin
      wait (test_go == WALK_TEST_BASE + 10);
      test_walk_isolation();
      test_go = 0;
    end
