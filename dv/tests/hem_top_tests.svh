  // ROUTE HELPERS
  typedef struct {
    int unsigned      vrf;
    logic             family;
    logic [KEY_W-1:0] prefix;
    int unsigned      len;
    logic [NH_W-1:0]  next_hop;
  } route_t;

  function automatic logic [KEY_W-1:0] ip4(int unsigned a, int unsigned b, int unsigned c,
                                           int unsigned d);
    return {96'd0, 8'(a), 8'(b), 8'(c), 8'(d)};
  endfunction

  function automatic route_t r4(int unsigned vrf, logic [KEY_W-1:0] prefix, int unsigned len,
                                logic [NH_W-1:0] next_hop);
    return '{vrf: vrf, family: FAM_V4, prefix: prefix, len: len, next_hop: next_hop};
  endfunction

  function automatic route_t r6(int unsigned vrf, logic [KEY_W-1:0] prefix, int unsigned len,
                                logic [NH_W-1:0] next_hop);
    return '{vrf: vrf, family: FAM_V6, prefix: prefix, len: len, next_hop: next_hop};
  endfunction

  // Checks the model against a hand-worked answer, so that a directed test
  // also guards the model.
  function automatic void expect_model(int unsigned vrf, logic family, logic [KEY_W-1:0] key,
                                       hem_rsp_status_e status, int unsigned len,
                                       logic [NH_W-1:0] next_hop);
    answer_t want = '{status: status, length: LEN_W'(len), next_hop: next_hop};
    answer_t got = model.lookup(vrf, family, key);
    if (got != want) begin
      fail($sformatf(
           "model: vrf %0d family %0d key %032h gives %s, worked answer %s",
           vrf,
           family,
           key,
           answer_str(
               got
           ),
           answer_str(
               want
           )
           ));
    end else begin
      pass();
    end
  endfunction

  function automatic void expect_status_count(int unsigned status, int unsigned count);
    if (status_count[status] != count) begin
      fail($sformatf(
           "%0d completions with status %0d (%s), expected %0d",
           status_count[status],
           status,
           status_name(
               status
           ),
           count
           ));
    end else begin
      pass();
    end
  endfunction

  // COMMON STEPS
  // Reset is asserted and released away from the clock edges. The task
  // returns just after the first edge that follows the release, so an access
  // posted then is driven from the second edge, where the block leaves
  // reset, and falls in the first cycle after it.
  task automatic apply_reset(int unsigned hold_cycles = 4, int unsigned preload = 0);
    epoch++;
    traffic_on = 1'b0;
    @(posedge clk);
    #3;
    rst_n = 1'b0;
    #1;
    check_quiet("just after reset is asserted");
    model.clear();
    lanes_clear();
    rings_clear();
    for (int unsigned i = 0; i < preload; i++) begin
      lane_q[i%2].push_back(gen.random_req(i % 2));
    end
    repeat (hold_cycles) @(posedge clk);
    #3;
    rst_n = 1'b1;
    @(posedge clk);
    #1;
  endtask

  task automatic wait_init();
    logic [31:0] status;
    longint unsigned start = cyc;
    forever begin
      reg_read(REG_STATUS, status);
      kick();
      if (status[0]) break;
      if (cyc - start > 3 * INIT_CYCLES) finish_fail("STATUS.INIT_DONE never set");
      repeat (250) @(posedge clk);
    end
    while (!init_seen) begin
      @(posedge clk);
      if (cyc - start > 3 * INIT_CYCLES) finish_fail("lanes never became ready after init");
    end
    note($sformatf(
         "init done, lanes ready %0d cycles after reset", first_ready_cycle - release_cycle));
  endtask

  task automatic start_test(int unsigned cmd_log2 = 5, int unsigned cpl_log2 = 5);
    apply_reset();
    wait_init();
    reg_write(REG_MAX_WEIGHT, 1);
    for (int p = 0; p < PARTS; p++) ring_setup(p, cmd_log2, cpl_log2);
    start_pollers();
  endtask

  task automatic map_vrf(int unsigned vrf, int unsigned partition, bit expect_taken);
    logic [31:0] data;
    bit busy = 1'b0;
    bit taken;
    for (int p = 0; p < PARTS; p++) begin
      for (int i = 0; i < submitted[p].size(); i++) if (submitted[p][i].cmd.vrf == vrf) busy = 1'b1;
    end
    taken = model.map_write(vrf, partition, busy);
    if (taken != expect_taken) begin
      fail($sformatf(
           "test plan: map of vrf %0d to %0d predicted %s",
           vrf,
           partition,
           taken ? "taken" : "refused"
           ));
    end
    reg_write(REG_MAP_VRF, vrf);
    reg_write(REG_MAP_PARTITION, partition);
    reg_read(REG_MAP_STATUS, data);
    if (data[1] != !taken) begin
      fail($sformatf(
           "map of vrf %0d to partition %0d: MAP_STATUS.REFUSED %0d, expected %0d",
           vrf,
           partition,
           data[1],
           !taken
           ));
    end
    reg_expect(REG_MAP_PARTITION, model.partition_of[vrf], 32'hF, $sformatf(
               "MAP_PARTITION of vrf %0d", vrf));
  endtask

  // Inserts the routes with lookups running, sweeps, replaces every next
  // hop, sweeps, then deletes them in random order with a sweep after each.
  task automatic route_cycle(int unsigned p, route_t routes[$], int unsigned vrfs[$]);
    route_t order[$];
    gen.traffic_vrfs = vrfs;

    traffic_on = 1'b1;
    foreach (routes[i]) begin
      ins(p, routes[i].vrf, routes[i].family, routes[i].prefix, routes[i].len, routes[i].next_hop,
          ($urandom_range(2) == 0) || i == routes.size() - 1);
    end
    wait_commands();
    traffic_on = 1'b0;
    sweep(vrfs);

    traffic_on = 1'b1;
    foreach (routes[i]) begin
      ins(p, routes[i].vrf, routes[i].family, routes[i].prefix, routes[i].len,
          routes[i].next_hop ^ 20'h5A5A5);
    end
    wait_commands();
    traffic_on = 1'b0;
    sweep(vrfs);

    order = routes;
    order.shuffle();
    foreach (order[i]) begin
      del(p, order[i].vrf, order[i].family, order[i].prefix, order[i].len);
      wait_commands();
      sweep(vrfs, 2);
    end
    del(p, order[0].vrf, order[0].family, order[0].prefix, order[0].len);
    wait_commands();
    foreach (vrfs[i]) begin
      if (!model.vrf_empty(vrfs[i]))
        fail($sformatf("model: vrf %0d not empty at the end", vrfs[i]));
    end
  endtask

  // LOOKUP PATH
  task automatic test_lookup_empty();
    apply_reset(4, 40);
    wait_init();
    wait_lookups();
    if (first_accept_cycle != first_ready_cycle) begin
      fail(
          $sformatf(
          "first request accepted at %0d, lanes ready at %0d", first_accept_cycle, first_ready_cycle
          ));
    end
    gen.traffic_vrfs.delete();
    for (int v = 0; v < 16; v++) gen.traffic_vrfs.push_back($urandom_range(VRFS - 1));
    lane_gap_pct = '{30, 30};
    traffic_on   = 1'b1;
    repeat (2000) @(posedge clk);
    traffic_on = 1'b0;
    wait_lookups();
    lane_gap_pct = '{0, 0};
  endtask

  task automatic test_lookup_default();
    route_t routes[$];
    start_test();
    routes.push_back(r4(5, ip4(0, 0, 0, 0), 0, 20'h11111));
    routes.push_back(r6(5, 128'h0, 0, 20'h22222));
    routes.push_back(r4(6, ip4(9, 9, 9, 9), 0, 20'h33333));  // bits beyond /0 are ignored
    routes.push_back(r4(6, ip4(10, 0, 0, 0), 8, 20'h44444));
    gen.traffic_vrfs = '{5, 6, 7};
    foreach (routes[i]) begin
      ins(0, routes[i].vrf, routes[i].family, routes[i].prefix, routes[i].len, routes[i].next_hop);
    end
    wait_commands();
    expect_model(5, FAM_V4, ip4(1, 2, 3, 4), RSP_DEFAULT, 0, 20'h11111);
    expect_model(5, FAM_V6, 128'hFFFF << 100, RSP_DEFAULT, 0, 20'h22222);
    expect_model(6, FAM_V4, ip4(10, 200, 0, 1), RSP_HIT, 8, 20'h44444);
    expect_model(6, FAM_V4, ip4(11, 0, 0, 0), RSP_DEFAULT, 0, 20'h33333);
    expect_model(6, FAM_V6, 128'h1, RSP_MISS, 0, 20'h0);
    expect_model(7, FAM_V4, ip4(1, 2, 3, 4), RSP_MISS, 0, 20'h0);
    sweep('{5, 6, 7}, 16);
    foreach (routes[i]) del(0, routes[i].vrf, routes[i].family, routes[i].prefix, routes[i].len);
    wait_commands();
    sweep('{5, 6}, 8);
    route_cycle(0, routes, '{5, 6, 7});
  endtask

  task automatic test_lookup_host32();
    route_t routes[$];
    start_test();
    routes.push_back(r4(9, ip4(10, 1, 2, 3), 32, 20'h00A01));
    routes.push_back(r4(9, ip4(10, 1, 2, 4), 32, 20'h00A02));
    routes.push_back(r4(9, ip4(0, 0, 0, 0), 32, 20'h00A03));
    routes.push_back(r4(9, ip4(255, 255, 255, 255), 32, 20'h00A04));
    routes.push_back(r4(9, ip4(10, 1, 2, 0), 24, 20'h00A05));
    map_vrf(9, 1, 1'b1);
    foreach (routes[i]) begin
      ins(1, routes[i].vrf, routes[i].family, routes[i].prefix, routes[i].len, routes[i].next_hop);
    end
    wait_commands();
    expect_model(9, FAM_V4, ip4(10, 1, 2, 3), RSP_HIT, 32, 20'h00A01);
    expect_model(9, FAM_V4, ip4(10, 1, 2, 5), RSP_HIT, 24, 20'h00A05);
    expect_model(9, FAM_V4, ip4(0, 0, 0, 1), RSP_MISS, 0, 20'h0);
    expect_model(9, FAM_V4, ip4(255, 255, 255, 255), RSP_HIT, 32, 20'h00A04);
    sweep('{9}, 16);
    foreach (routes[i]) del(1, routes[i].vrf, routes[i].family, routes[i].prefix, routes[i].len);
    wait_commands();
    route_cycle(1, routes, '{9});
  endtask

  task automatic test_lookup_v6_64();
    route_t routes[$];
    start_test();
    routes.push_back(r6(12, 128'h2001_0db8_0000_0001_0000_0000_0000_0000, 64, 20'h06401));
    routes.push_back(r6(12, 128'h2001_0db8_0000_0002_0000_0000_0000_0000, 64, 20'h06402));
    routes.push_back(r6(12, 128'h2001_0db8_0000_0000_0000_0000_0000_0000, 48, 20'h04801));
    routes.push_back(r6(13, 128'hFFFF_FFFF_FFFF_FFFF_0000_0000_0000_0000, 64, 20'h06403));
    routes.push_back(r6(13, 128'h0000_0000_0000_0000_0000_0000_0000_0000, 64, 20'h06404));
    routes.push_back(r4(13, ip4(32, 1, 13, 184), 32, 20'h03201));  // same VRF, other family
    map_vrf(12, 2, 1'b1);
    map_vrf(13, 2, 1'b1);
    foreach (routes[i]) begin
      ins(2, routes[i].vrf, routes[i].family, routes[i].prefix, routes[i].len, routes[i].next_hop);
    end
    wait_commands();
    expect_model(12, FAM_V6, 128'h2001_0db8_0000_0002_FFFF_FFFF_FFFF_FFFF, RSP_HIT, 64, 20'h06402);
    expect_model(12, FAM_V6, 128'h2001_0db8_0000_0003_0000_0000_0000_0000, RSP_HIT, 48, 20'h04801);
    expect_model(13, FAM_V6, '1, RSP_HIT, 64, 20'h06403);
    expect_model(13, FAM_V4, ip4(32, 1, 13, 184), RSP_HIT, 32, 20'h03201);
    sweep('{12, 13}, 16);
    foreach (routes[i]) del(2, routes[i].vrf, routes[i].family, routes[i].prefix, routes[i].len);
    wait_commands();
    route_cycle(2, routes, '{12, 13});
  endtask

  task automatic test_lookup_ovf();
    route_t routes[$];
    start_test();
    routes.push_back(r6(20, 128'h2001_0db8_0000_0000_0000_0000_0000_0000, 32, 20'h00032));
    routes.push_back(r6(20, 128'h2001_0db8_0000_0000_0000_0000_0000_0001, 128, 20'h00128));
    routes.push_back(r6(20, 128'h2001_0db8_0000_0000_0000_0000_0000_0000, 96, 20'h00096));
    routes.push_back(r6(20, 128'h2001_0db8_0000_0000_8000_0000_0000_0000, 65, 20'h00065));
    routes.push_back(r6(21, 128'h2001_0db8_0000_0000_0000_0000_0000_0001, 128, 20'h10128));
    routes.push_back(r6(22, 128'h2001_0db8_0000_0000_0000_0000_0000_0000, 65, 20'h20065));
    routes.push_back(r6(22, 128'hFFFF_FFFF_FFFF_FFFF_FFFF_FFFF_FFFF_FFFF, 128, 20'h2FFFF));
    foreach (routes[i]) begin
      ins(3, routes[i].vrf, routes[i].family, routes[i].prefix, routes[i].len, routes[i].next_hop,
          1'b0);
    end
    doorbell(3);
    wait_commands();
    expect_status_count(ST_BAD_CMD, 7);  // partition 3 owns none of them yet
    map_vrf(20, 3, 1'b1);
    map_vrf(21, 3, 1'b1);
    map_vrf(22, 3, 1'b1);
    foreach (routes[i]) begin
      ins(3, routes[i].vrf, routes[i].family, routes[i].prefix, routes[i].len, routes[i].next_hop);
    end
    wait_commands();
    expect_model(20, FAM_V6, 128'h2001_0db8_0000_0000_0000_0000_0000_0001, RSP_HIT, 128, 20'h00128);
    expect_model(20, FAM_V6, 128'h2001_0db8_0000_0000_0000_0000_0000_0002, RSP_HIT, 96, 20'h00096);
    expect_model(20, FAM_V6, 128'h2001_0db8_0000_0000_8000_0000_0000_0005, RSP_HIT, 65, 20'h00065);
    expect_model(20, FAM_V6, 128'h2001_0db8_0000_0001_0000_0000_0000_0000, RSP_HIT, 32, 20'h00032);
    expect_model(21, FAM_V6, 128'h2001_0db8_0000_0000_0000_0000_0000_0001, RSP_HIT, 128, 20'h10128);
    expect_model(21, FAM_V6, 128'h2001_0db8_0000_0000_0000_0000_0000_0002, RSP_MISS, 0, 20'h0);
    expect_model(22, FAM_V6, 128'h2001_0db8_0000_0000_7FFF_0000_0000_0000, RSP_HIT, 65, 20'h20065);
    sweep('{20, 21, 22}, 16);
    foreach (routes[i]) del(3, routes[i].vrf, routes[i].family, routes[i].prefix, routes[i].len);
    wait_commands();
    route_cycle(3, routes, '{20, 21, 22});
  endtask

  task automatic test_lookup_adjacent();
    route_t routes[$];
    start_test();
    routes.push_back(r4(30, ip4(10, 0, 0, 0), 25, 20'h0AD01));
    routes.push_back(r4(30, ip4(10, 0, 0, 128), 25, 20'h0AD02));
    routes.push_back(r4(30, ip4(10, 0, 1, 0), 24, 20'h0AD03));
    routes.push_back(r4(30, ip4(10, 0, 2, 0), 23, 20'h0AD04));
    routes.push_back(r6(30, 128'h2001_0db8_0000_0001_0000_0000_0000_0000, 64, 20'h6AD01));
    routes.push_back(r6(30, 128'h2001_0db8_0000_0002_0000_0000_0000_0000, 64, 20'h6AD02));
    routes.push_back(r6(30, 128'h2001_0db8_0000_0003_0000_0000_0000_0000, 63, 20'h6AD03));
    expect_model(30, FAM_V4, ip4(10, 0, 0, 127), RSP_MISS, 0, 20'h0);
    route_cycle(0, routes, '{30});
  endtask

  task automatic test_lookup_all_ones();
    route_t routes[$];
    start_test();
    routes.push_back(r4(40, ip4(255, 255, 255, 255), 32, 20'h0FF01));
    routes.push_back(r4(40, ip4(255, 255, 255, 0), 24, 20'h0FF02));
    routes.push_back(r4(40, ip4(128, 0, 0, 0), 1, 20'h0FF03));
    routes.push_back(r4(40, ip4(255, 255, 0, 0), 16, 20'h0FF04));
    routes.push_back(r4(40, ip4(255, 255, 255, 254), 32, 20'h0FF05));
    routes.push_back(r6(40, 128'hFFFF_FFFF_FFFF_FFFF_0000_0000_0000_0000, 64, 20'h6FF01));
    routes.push_back(r6(40, 128'hFFFF_0000_0000_0000_0000_0000_0000_0000, 16, 20'h6FF02));
    routes.push_back(r6(40, 128'h8000_0000_0000_0000_0000_0000_0000_0000, 1, 20'h6FF03));
    routes.push_back(r6(40, 128'hFFFF_FFFF_FFFF_FFFF_FFFF_FFFF_FFFF_FFFF, 128, 20'h6FF04));
    routes.push_back(r6(40, 128'hFFFF_FFFF_FFFF_FFFF_FFFF_FFFF_FFFF_FFF0, 124, 20'h6FF05));
    route_cycle(0, routes, '{40});
  endtask

  task automatic test_lookup_nested();
    route_t routes[$];
    start_test();
    routes.push_back(r4(50, ip4(10, 0, 0, 0), 8, 20'h0E008));
    routes.push_back(r4(50, ip4(10, 0, 0, 0), 16, 20'h0E016));
    routes.push_back(r4(50, ip4(10, 0, 0, 0), 24, 20'h0E024));
    routes.push_back(r4(50, ip4(10, 0, 0, 0), 32, 20'h0E032));
    routes.push_back(r4(50, ip4(10, 0, 0, 128), 25, 20'h0E025));
    routes.push_back(r4(50, ip4(10, 128, 0, 0), 9, 20'h0E009));
    routes.push_back(r6(50, 128'h2001_0db8_0000_0000_0000_0000_0000_0000, 32, 20'h6E032));
    routes.push_back(r6(50, 128'h2001_0db8_0000_0000_0000_0000_0000_0000, 48, 20'h6E048));
    routes.push_back(r6(50, 128'h2001_0db8_0000_0000_0000_0000_0000_0000, 64, 20'h6E064));
    routes.push_back(r6(50, 128'h2001_0db8_0000_0000_0000_0000_0000_0000, 80, 20'h6E080));
    route_cycle(0, routes, '{50});
  endtask

  // Both lanes at full rate on a populated table.
  task automatic test_lookup_rate();
    int unsigned worst;
    start_test();
    for (int v = 0; v < 8; v++) begin
      ins(0, 70 + v, FAM_V4, ip4(10, v, 0, 0), 16, 20'(v));
      ins(0, 70 + v, FAM_V4, ip4(10, v, 7, 0), 24, 20'(v + 100));
      ins(0, 70 + v, FAM_V6, 128'h2001_0db8 << 96 | 128'(v) << 64, 64, 20'(v + 200));
      ins(0, 70 + v, FAM_V4, ip4(0, 0, 0, 0), 0, 20'(v + 300));
    end
    wait_commands();
    gen.traffic_vrfs = '{70, 71, 72, 73, 74, 75, 76, 77};
    traffic_on = 1'b1;
    repeat (100) @(posedge clk);
    measure_start();
    repeat (4000) @(posedge clk);
    worst = measure_stop("full rate, no commands");
    lookup_targets("full rate, no commands");
    traffic_on = 1'b0;
    wait_lookups();
    if (worst != 900) fail($sformatf("lane accept rate %0d per mille, expected 900", worst));
    if (latency_min != LATENCY || latency_max != LATENCY) fail("lookup latency not constant");
  endtask

  // COMMAND PATH
  task automatic test_cmd_basic();
    start_test();
    gen.traffic_vrfs = '{80, 81, 82};
    traffic_on = 1'b1;
    map_vrf(81, 1, 1'b1);

    // Insert into an empty VRF, then into the same leaf, then replace
    ins(0, 80, FAM_V4, ip4(192, 168, 0, 0), 16, 20'h0C0A8);
    wait_commands();
    ins(0, 80, FAM_V4, ip4(192, 168, 10, 0), 24, 20'h0C0AA);
    ins(0, 80, FAM_V4, ip4(172, 16, 0, 0), 12, 20'h0AC10);
    wait_commands();
    ins(0, 80, FAM_V4, ip4(192, 168, 99, 99), 16, 20'h0BEEF);  // replace, host bits ignored
    wait_commands();
    expect_model(80, FAM_V4, ip4(192, 168, 1, 1), RSP_HIT, 16, 20'h0BEEF);

    // Delete of an absent route, then of a present one
    del(0, 80, FAM_V4, ip4(192, 168, 11, 0), 24);
    del(0, 80, FAM_V4, ip4(192, 168, 0, 0), 17);
    del(0, 80, FAM_V6, 128'h0, 0);
    wait_commands();
    expect_status_count(ST_NOT_FOUND, 3);
    del(0, 80, FAM_V4, ip4(172, 16, 0, 0), 12);
    wait_commands();
    traffic_on = 1'b0;
    sweep('{80, 81, 82}, 16);

    // Bad commands change nothing
    traffic_on = 1'b1;
    begin
      hem_cmd_t cmd;
      cmd = gen.make_cmd(OP_INSERT, FAM_V4, 80, ip4(1, 0, 0, 0), 8, 20'h1);
      cmd.opcode = OP_NOP;
      submit(0, cmd);
      cmd = gen.make_cmd(OP_INSERT, FAM_V4, 80, ip4(1, 0, 0, 0), 8, 20'h1);
      cmd.opcode = hem_opcode_e'(4'd3);
      submit(0, cmd);
      cmd = gen.make_cmd(OP_DELETE, FAM_V4, 80, ip4(192, 168, 10, 0), 24, 20'h1);
      cmd.opcode = hem_opcode_e'(4'd15);
      submit(0, cmd);
    end
    ins(0, 80, FAM_V4, ip4(1, 0, 0, 0), 33, 20'h2);
    ins(0, 80, FAM_V6, 128'h1, 129, 20'h3);
    ins(0, 80, FAM_V6, 128'h1, 255, 20'h3);
    ins(0, VRFS, FAM_V4, ip4(1, 0, 0, 0), 8, 20'h4);
    ins(0, 4095, FAM_V6, 128'h0, 0, 20'h5);
    ins(0, 81, FAM_V4, ip4(1, 0, 0, 0), 8, 20'h6);  // vrf 81 belongs to partition 1
    del(0, 80, FAM_V4, ip4(192, 168, 10, 0), 33);
    ins(1, 80, FAM_V4, ip4(192, 168, 10, 0), 24, 20'h7);  // vrf 80 belongs to partition 0
    wait_commands();
    expect_status_count(ST_BAD_CMD, 11);
    ins(1, 81, FAM_V4, ip4(1, 0, 0, 0), 8, 20'h8);
    wait_commands();
    traffic_on = 1'b0;
    sweep('{80, 81, 82}, 16);
  endtask

  // One partition's completion ring stays full while another runs. Routes
  // are spread so that every table stays within one node.
  task automatic test_cpl_full();
    int unsigned done_before;
    start_test();
    ring_setup(1, 5, 2);  // three usable completion entries
    for (int v = 0; v < 4; v++) begin
      map_vrf(90 + v, 1, 1'b1);
      map_vrf(94 + v, 2, 1'b1);
    end
    gen.traffic_vrfs = '{90, 91, 92, 93, 94, 95, 96, 97};
    traffic_on = 1'b1;
    hold_cpl[1] = 1'b1;
    for (int i = 0; i < 10; i++) begin
      ins(1, 90 + i % 4, FAM_V4, ip4(10, i, 0, 0), 16, 20'(i), 1'b0);
      ins(2, 94 + i % 4, FAM_V4, ip4(10, i, 0, 0), 16, 20'(i + 16), 1'b0);
    end
    doorbell(1);
    doorbell(2);
    wait_partition(2);
    repeat (2000) @(posedge clk);
    kick();
    done_before = unread[1].size();
    if (done_before != cpl_size[1] - 1) begin
      fail($sformatf(
           "partition 1 wrote %0d completions into a ring with room for %0d",
           done_before,
           cpl_size[1] - 1
           ));
    end else begin
      pass();
    end
    hold_cpl[1] = 1'b0;
    wait_commands();
    traffic_on = 1'b0;
    expect_status_count(ST_SUCCESS, 20);
    sweep(gen.traffic_vrfs, 4);
  endtask

  // VRF to partition map: refused for a VRF with routes or a queued command.
  task automatic test_map();
    start_test();
    ring_setup(1, 5, 1);  // one usable completion entry
    reg_write(REG_IRQ_ENABLE, IRQ_MAP_REFUSED);
    gen.traffic_vrfs = '{60, 61};
    traffic_on = 1'b1;

    map_vrf(60, 1, 1'b1);
    ins(1, 60, FAM_V6, 128'h2001_0db8 << 96, 32, 20'h60001);
    wait_commands();
    map_vrf(60, 2, 1'b0);
    reg_expect(REG_IRQ_STATUS, IRQ_MAP_REFUSED, IRQ_MAP_REFUSED, "IRQ_STATUS.MAP_REFUSED");
    if (!irq) fail("irq_o low with MAP_REFUSED set and enabled");
    reg_write(REG_IRQ_STATUS, IRQ_MAP_REFUSED);
    reg_expect(REG_IRQ_STATUS, 0, IRQ_MAP_REFUSED, "IRQ_STATUS.MAP_REFUSED after clear");
    repeat (2) @(posedge clk);
    if (irq) fail("irq_o high after MAP_REFUSED was cleared");

    // A command for vrf 61 waits in partition 1's queue behind a full
    // completion ring.
    map_vrf(61, 1, 1'b1);
    hold_cpl[1] = 1'b1;
    ins(1, 60, FAM_V4, ip4(10, 0, 0, 0), 8, 20'h60002);
    ins(1, 61, FAM_V4, ip4(10, 0, 0, 0), 8, 20'h61001);
    begin
      longint unsigned start = cyc;
      while (!(submitted[1].size() == 1 && submitted[1][0].fetched)) begin
        @(posedge clk);
        if (cyc - start > 20000) finish_fail("command for vrf 61 never fetched");
      end
    end
    repeat (200) @(posedge clk);
    kick();
    map_vrf(61, 2, 1'b0);
    hold_cpl[1] = 1'b0;
    wait_commands();
    map_vrf(61, 2, 1'b0);  // now it has a route

    del(1, 61, FAM_V4, ip4(10, 0, 0, 0), 8);
    wait_commands();
    map_vrf(61, 2, 1'b1);
    ins(1, 61, FAM_V4, ip4(10, 0, 0, 0), 8, 20'h61002);  // now foreign to partition 1
    ins(2, 61, FAM_V4, ip4(10, 0, 0, 0), 8, 20'h61003);
    wait_commands();
    del(1, 60, FAM_V6, 128'h2001_0db8 << 96, 32);
    del(1, 60, FAM_V4, ip4(10, 0, 0, 0), 8);
    wait_commands();
    map_vrf(60, 0, 1'b1);
    traffic_on = 1'b0;
    sweep('{60, 61}, 4);
  endtask

  // More commands than either ring holds, so both wrap several times.
  task automatic test_ring_wrap();
    start_test();
    ring_setup(0, 3, 2);
    ring_setup(1, 1, 1);
    map_vrf(101, 1, 1'b1);
    gen.traffic_vrfs = '{100, 101};
    traffic_on = 1'b1;
    for (int i = 0; i < 40; i += 2) begin
      int unsigned batch = $urandom_range(1, 6);
      ins(0, 100, FAM_V4, ip4(10, i % 5, 0, 0), 16, 20'(i), 1'b0);
      del(0, 100, FAM_V4, ip4(10, i % 5, 0, 0), 16, 1'b0);
      if (i % batch == 0) doorbell(0);
      ins(1, 101, FAM_V6, 128'h2001_0db8 << 96 | 128'(i) << 64, 64, 20'(i));
      del(1, 101, FAM_V6, 128'h2001_0db8 << 96 | 128'(i) << 64, 64);
    end
    doorbell(0);
    wait_commands();
    traffic_on = 1'b0;
    expect_status_count(ST_SUCCESS, 80);
    sweep('{100, 101}, 4);
  endtask

  // AXI ERRORS
  task automatic axi_error_common(bit read_error);
    logic [31:0] data;
    longint unsigned start;
    start_test(4, 4);
    for (int v = 0; v < 4; v++) begin
      map_vrf(110 + v, 1, 1'b1);
      map_vrf(114 + v, 2, 1'b1);
    end
    reg_write(REG_IRQ_ENABLE, IRQ_RING_ERROR);
    gen.traffic_vrfs = '{110, 111, 112, 113, 114, 115, 116, 117};
    traffic_on = 1'b1;
    if (read_error) u_mem.arm_read_error(cmd_base[1], cmd_base[1] + 64'(32 * cmd_size[1]), 1);
    else u_mem.arm_write_error(cpl_base[1], cpl_base[1] + 64'(16 * cpl_size[1]), 2);

    for (int i = 0; i < 12; i++) begin
      ins(1, 110 + i % 4, FAM_V4, ip4(10, i, 0, 0), 16, 20'(i), i == 3 || i == 7 || i == 11);
      ins(2, 114 + i % 4, FAM_V4, ip4(10, i, 0, 0), 16, 20'(i), i == 5 || i == 11);
    end
    wait_partition(2);

    start = cyc;
    do begin
      reg_read(REG_RING_STOPPED, data);
      kick();
      if (cyc - start > 50000) finish_fail("RING_STOPPED bit 1 never set");
    end while (!data[1]);
    if (data[0] || data[2] || data[3]) fail($sformatf("RING_STOPPED 0x%08h", data));
    reg_expect(preg(1, P_STATUS), 32'h5, 32'h7, "partition 1 STATUS (STOPPED, SLVERR)");
    reg_expect(preg(2, P_STATUS), 32'h0, 32'h7, "partition 2 STATUS");
    reg_expect(REG_IRQ_STATUS, IRQ_RING_ERROR, IRQ_RING_ERROR, "IRQ_STATUS.RING_ERROR");
    if (!irq) fail("irq_o low with RING_ERROR set and enabled");

    // Everything fetched before the error runs to its end; nothing after.
    repeat (3000) @(posedge clk);
    kick();
    if (read_error) begin
      int unsigned failed_index = int'((last_read_error_addr - cmd_base[1]) >> 5);
      if (read_errors_seen != 1) fail($sformatf("%0d read errors seen", read_errors_seen));
      reg_expect(preg(1, P_CMD_CONS), failed_index, 32'hFFFF, "partition 1 CMD_CONS");
      if (submitted[1].size() == 0 || submitted[1][0].index != failed_index) begin
        fail($sformatf(
             "partition 1: %0d commands left, first at %0d, read error at %0d",
             submitted[1].size(),
             (submitted[1].size() != 0) ? submitted[1][0].index : 0,
             failed_index
             ));
      end
    end else begin
      if (write_errors_seen != 1) fail($sformatf("%0d write errors seen", write_errors_seen));
      if (stored_count[1] != 2 || submitted[1].size() != 10) begin
        fail($sformatf(
             "partition 1: %0d completions stored and %0d left after a write error",
             stored_count[1],
             submitted[1].size()
             ));
      end
    end

    reg_write(REG_IRQ_STATUS, IRQ_RING_ERROR);
    reg_expect(REG_IRQ_STATUS, 0, IRQ_RING_ERROR, "IRQ_STATUS.RING_ERROR after clear");
    reg_write(preg(1, P_CTRL), CTRL_ENABLE | CTRL_RESTART);
    reg_expect(preg(1, P_CTRL), CTRL_ENABLE, 32'h3, "partition 1 CTRL after restart");
    wait_commands();
    reg_expect(preg(1, P_STATUS), 32'h0, 32'h1, "partition 1 STATUS.STOPPED after restart");
    reg_expect(REG_RING_STOPPED, 32'h0, 32'hF, "RING_STOPPED after restart");
    traffic_on = 1'b0;
    expect_status_count(ST_SUCCESS, 24);
    sweep(gen.traffic_vrfs, 4);
  endtask

  task automatic test_axi_read_error();
    axi_error_common(1'b1);
  endtask

  task automatic test_axi_write_error();
    axi_error_common(1'b0);
  endtask

  // RANDOM COMMANDS
  // Commands for all partitions are queued in random order with random
  // pauses; each partition's producer takes them as its ring has room.
  task automatic random_commands(int unsigned count, int unsigned part_vrfs[PARTS][$]);
    for (int unsigned i = 0; i < count * PARTS; i++) begin
      int unsigned p = $urandom_range(PARTS - 1);
      int unsigned vrf = part_vrfs[p][$urandom_range(part_vrfs[p].size()-1)];
      submit(p, gen.random_cmd(vrf), $urandom_range(2) == 0);
      if ($urandom_range(31) == 0) repeat ($urandom_range(200)) @(posedge clk);
    end
    for (int p = 0; p < PARTS; p++) doorbell(p);
  endtask

  task automatic test_random();
    int unsigned part_vrfs[PARTS][$];
    int unsigned all_vrfs[$];
    int unsigned worst;
    int unsigned count = 150;
    void'($value$plusargs("COMMANDS=%d", count));
    start_test();
    u_mem.set_backpressure(70, 2, 24);
    for (int v = 0; v < 32; v++) begin
      int unsigned vrf = 8 * v + $urandom_range(7);
      int unsigned p = v % PARTS;
      if (p != 0) map_vrf(vrf, p, 1'b1);
      part_vrfs[p].push_back(vrf);
      all_vrfs.push_back(vrf);
    end
    gen.traffic_vrfs = all_vrfs;
    traffic_on = 1'b1;
    repeat (50) @(posedge clk);
    measure_start();
    random_commands(count, part_vrfs);
    wait_commands(400000);
    worst = measure_stop("full rate with commands running");
    lookup_targets("full rate with commands running");
    traffic_on = 1'b0;
    wait_lookups();
    if (worst < 899) fail($sformatf("lane accept rate %0d per mille while commands ran", worst));
    // Commands wait in deep rings behind others of their partition, so
    // these figures hold queueing and are printed against no target.
    status_report();
    latency_report("insert, doorbell to completion", insert_latency);
    latency_report("insert, command read to completion", insert_engine);
    latency_report("delete, doorbell to completion", delete_latency);
    sweep(all_vrfs, 4);
  endtask

  // Unloaded command latency, one command at a time, lanes at full rate.
  task automatic test_cmd_latency();
    int unsigned worst;
    start_test();
    for (int v = 0; v < 16; v++) gen.traffic_vrfs.push_back(120 + v);
    traffic_on = 1'b1;
    repeat (50) @(posedge clk);
    measure_start();
    for (int i = 0; i < 48; i++) begin
      int unsigned vrf = 120 + i % 16;
      if (i % 2 == 0) ins(0, vrf, FAM_V4, ip4(10, i, i, 0), 24, 20'(i));
      else ins(0, vrf, FAM_V6, 128'h2001_0db8 << 96 | 128'(i) << 80, 48, 20'(i));
      wait_commands();
      repeat ($urandom_range(30)) @(posedge clk);
    end
    for (int i = 0; i < 48; i++) begin
      int unsigned vrf = 120 + i % 16;
      if (i % 2 == 0) del(0, vrf, FAM_V4, ip4(10, i, i, 0), 24);
      else del(0, vrf, FAM_V6, 128'h2001_0db8 << 96 | 128'(i) << 80, 48);
      wait_commands();
    end
    worst = measure_stop("full rate, one command at a time");
    lookup_targets("full rate, one command at a time");
    traffic_on = 1'b0;
    wait_lookups();
    if (worst < 899) fail($sformatf("lane accept rate %0d per mille while commands ran", worst));
    status_report();
    latency_report("insert, doorbell to completion", insert_latency, 100);
    latency_report("insert, command read to completion", insert_engine, 100);
    latency_report("delete, doorbell to completion", delete_latency, 100);
    latency_report("delete, command read to completion", delete_engine, 100);
    latency_check("insert, doorbell to completion", insert_latency);
    latency_check("insert, command read to completion", insert_engine);
    latency_check("delete, doorbell to completion", delete_latency);
    latency_check("delete, command read to completion", delete_engine);
  endtask

  // RESET
  // Reset lands in mid-traffic, then again during init. After each, a
  // register access and a lane request start in the first cycle.
  task automatic first_cycle_access();
    logic [31:0] data;
    u_axil.delay_pct = 0;
    reg_read(REG_ID, data);
    if (data != ID_VALUE) fail($sformatf("ID 0x%08h in the first cycle after reset", data));
    if (!first_cycle_register) fail("no register access was driven in the first cycle after reset");
    reg_write(REG_SCRUB_PERIOD, 32'h21);
    reg_expect(REG_SCRUB_PERIOD, 32'h21, 32'hFF, "SCRUB_PERIOD written in init");
    reg_expect(REG_STATUS, 0, 32'h1, "STATUS.INIT_DONE during init");
    u_axil.delay_pct = 30;
  endtask

  task automatic test_reset();
    start_test();
    map_vrf(130, 1, 1'b1);
    gen.traffic_vrfs = '{130, 131, 132};
    traffic_on = 1'b1;
    for (int i = 0; i < 6; i++) begin
      ins(1, 130, FAM_V4, ip4(10, i, 0, 0), 16, 20'(i));
      ins(0, 131 + i % 2, FAM_V6, 128'h2001_0db8 << 96 | 128'(i) << 64, 64, 20'(i));
    end
    wait_commands();
    for (int i = 0; i < 6; i++) begin
      del(1, 130, FAM_V4, ip4(10, i, 0, 0), 16, 1'b0);
      ins(0, 131, FAM_V4, ip4(10, 2 * i, 0, 0), 16, 20'(i), 1'b0);
    end
    doorbell(1);
    doorbell(0);
    repeat ($urandom_range(10, 60)) @(posedge clk);
    note("reset in mid-command");

    apply_reset(3, 40);
    first_cycle_access();
    repeat ($urandom_range(100, 5000)) @(posedge clk);
    note("reset during init");
    apply_reset(2, 40);
    first_cycle_access();
    wait_init();
    wait_lookups();
    if (first_accept_cycle != first_ready_cycle) begin
      fail(
          $sformatf(
          "first request accepted at %0d, lanes ready at %0d", first_accept_cycle, first_ready_cycle
          ));
    end

    // Registers are back at reset values and the tables are empty
    reg_expect(REG_MAP_VRF, 0, 32'hFFF, "MAP_VRF");
    reg_write(REG_MAP_VRF, 130);
    reg_expect(REG_MAP_PARTITION, 0, 32'hF, "MAP_PARTITION of vrf 130");
    reg_expect(preg(1, P_CTRL), 0, 32'h3, "CTRL");
    reg_expect(preg(1, P_CMD_CONS), 0, 32'hFFFF, "CMD_CONS");
    reg_expect(preg(1, P_CPL_PROD), 0, 32'hFFFF, "CPL_PROD");
    reg_expect(preg(1, P_WEIGHT), 1, 32'hFF, "WEIGHT");
    reg_expect(REG_SCRUB_PERIOD, 32'h21, 32'hFF, "SCRUB_PERIOD");
    sweep('{130, 131, 132}, 16);

    reg_write(REG_MAX_WEIGHT, 1);
    for (int p = 0; p < PARTS; p++) ring_setup(p, 5, 5);
    start_pollers();
    traffic_on = 1'b1;
    ins(0, 130, FAM_V4, ip4(10, 0, 0, 0), 8, 20'h130);
    ins(0, 131, FAM_V6, 128'h2001_0db8 << 96, 32, 20'h131);
    wait_commands();
    traffic_on = 1'b0;
    sweep('{130, 131}, 4);
  endtask

  // REGISTERS
  task automatic test_regs();
    logic [31:0] data;
    apply_reset();
    first_cycle_access();
    reg_expect(REG_ID, ID_VALUE, '1, "ID");
    reg_expect(REG_VRFS, VRFS, '1, "VRFS");
    reg_expect(REG_PARTITIONS, PARTS, '1, "PARTITIONS");
    reg_expect(REG_IRQ_STATUS, 0, 32'h1F, "IRQ_STATUS");
    reg_expect(REG_IRQ_ENABLE, 0, 32'h1F, "IRQ_ENABLE");
    reg_expect(REG_MAX_WEIGHT, 1, 32'hFF, "MAX_WEIGHT");
    reg_expect(REG_MAP_VRF, 0, 32'hFFF, "MAP_VRF");
    reg_expect(REG_MAP_PARTITION, 0, 32'hF, "MAP_PARTITION");
    reg_expect(REG_MAP_STATUS, 0, 32'h2, "MAP_STATUS");
    reg_expect(REG_RING_STOPPED, 0, 32'hF, "RING_STOPPED");
    for (int p = 0; p < PARTS; p++) begin
      reg_expect(preg(p, P_CMD_BASE_LO), 0, '1, "CMD_BASE_LO");
      reg_expect(preg(p, P_CMD_BASE_HI), 0, '1, "CMD_BASE_HI");
      reg_expect(preg(p, P_CMD_SIZE), 1, 32'hF, "CMD_SIZE");
      reg_expect(preg(p, P_CMD_PROD), 0, 32'hFFFF, "CMD_PROD");
      reg_expect(preg(p, P_CMD_CONS), 0, 32'hFFFF, "CMD_CONS");
      reg_expect(preg(p, P_CPL_BASE_LO), 0, '1, "CPL_BASE_LO");
      reg_expect(preg(p, P_CPL_BASE_HI), 0, '1, "CPL_BASE_HI");
      reg_expect(preg(p, P_CPL_SIZE), 1, 32'hF, "CPL_SIZE");
      reg_expect(preg(p, P_CPL_PROD), 0, 32'hFFFF, "CPL_PROD");
      reg_expect(preg(p, P_CPL_CONS), 0, 32'hFFFF, "CPL_CONS");
      reg_expect(preg(p, P_WEIGHT), 1, 32'hFF, "WEIGHT");
      reg_expect(preg(p, P_CTRL), 0, 32'h3, "CTRL");
      reg_expect(preg(p, P_STATUS), 32'h0, 32'h7, "STATUS");
    end

    // Read and write back, low bits of the bases, byte strobes
    reg_write(preg(2, P_CMD_BASE_LO), 32'hDEAD_BEFF);
    reg_expect(preg(2, P_CMD_BASE_LO), 32'hDEAD_BEE0, '1, "CMD_BASE_LO bits 4:0");
    reg_write(preg(2, P_CPL_BASE_LO), 32'h1234_567F);
    reg_expect(preg(2, P_CPL_BASE_LO), 32'h1234_5670, '1, "CPL_BASE_LO bits 3:0");
    reg_write(preg(2, P_CMD_BASE_HI), 32'hA5A5_0000, 4'b1000);
    reg_expect(preg(2, P_CMD_BASE_HI), 32'hA500_0000, '1, "CMD_BASE_HI with one strobe");
    reg_write(preg(3, P_WEIGHT), 32'h0000_0042);
    reg_expect(preg(3, P_WEIGHT), 32'h42, 32'hFF, "WEIGHT");
    reg_write(REG_MAX_WEIGHT, 32'h0000_00C8);
    reg_expect(REG_MAX_WEIGHT, 32'hC8, 32'hFF, "MAX_WEIGHT");
    reg_write(REG_IRQ_ENABLE, 32'h1F);
    reg_expect(REG_IRQ_ENABLE, 32'h1F, 32'h1F, "IRQ_ENABLE");
    reg_write(REG_IRQ_ENABLE, 32'h0);
    reg_write(REG_ACCT_SELECT, 32'h0000_0D03);
    reg_expect(REG_ACCT_SELECT, 32'h0000_0D03, 32'h1F0F, "ACCT_SELECT");
    reg_write(REG_ACCT_SELECT, 32'h0000_0002, 4'b0001);
    reg_expect(REG_ACCT_SELECT, 32'h0000_0D02, 32'h1F0F, "ACCT_SELECT with byte 0 only");
    reg_write(REG_ACCT_SELECT, 32'h0);

    // Unmapped addresses read 0 and complete with OKAY
    reg_write(16'h0FFC, 32'hFFFF_FFFF);
    reg_expect(16'h0FFC, 0, '1, "unmapped 0x0FFC");
    reg_expect(16'h8000, 0, '1, "unmapped 0x8000");
    reg_expect(preg(PARTS, P_CTRL), 0, '1, "partition block past the last partition");

    // An index is taken modulo the ring size; bases are fixed while enabled
    reg_write(preg(2, P_CMD_SIZE), 3);
    reg_write(preg(2, P_CMD_PROD), 32'h25);
    reg_expect(preg(2, P_CMD_PROD), 5, 32'hFFFF, "CMD_PROD written outside the ring");
    reg_write(preg(2, P_CMD_PROD), 0);

    wait_init();
    reg_expect(REG_STATUS, 1, 32'h1, "STATUS.INIT_DONE");
    begin
      longint unsigned init_time = first_ready_cycle - release_cycle;
      if (init_time < INIT_CYCLES || init_time > INIT_CYCLES + 100) begin
        fail($sformatf(
             "lanes ready %0d cycles after reset, specified %0d plus a few", init_time, INIT_CYCLES
             ));
      end
    end
    ring_setup(2, 3, 3);
    reg_write(preg(2, P_CMD_BASE_LO), 32'h0000_1000);
    reg_write(preg(2, P_CMD_SIZE), 5);
    reg_write(preg(2, P_CPL_SIZE), 5);
    reg_expect(preg(2, P_CMD_BASE_LO), cmd_base[2][31:0], '1, "CMD_BASE_LO written while enabled");
    reg_expect(preg(2, P_CMD_SIZE), 3, 32'hF, "CMD_SIZE written while enabled");
    reg_expect(preg(2, P_CPL_SIZE), 3, 32'hF, "CPL_SIZE written while enabled");
    reg_read(preg(2, P_STATUS), data);
    if (data[3] != 1'b1) fail("STATUS.PHASE is not 1 after enable");
  endtask

  // ISOLATION AND WEIGHTS
  // One partition floods its ring with insert and delete pairs while
  // another sends one command at a time.
  bit flood_on = 1'b0;

  task automatic flood(int unsigned p, int unsigned vrf);
    int unsigned i = 0;
    while (flood_on) begin
      while (sw_queue[p].size() >= 8) @(posedge clk);
      ins(p, vrf, FAM_V4, ip4(10, i % 7, 0, 0), 16, 20'(i), 1'b0);
      del(p, vrf, FAM_V4, ip4(10, i % 7, 0, 0), 16, 1'b0);
      i++;
      if (i % 4 == 0) doorbell(p);
    end
    doorbell(p);
  endtask

  task automatic victim_commands(int unsigned p, int unsigned vrf, int unsigned count,
                                 ref int latency[$]);
    latency.delete();
    for (int i = 0; i < count; i++) begin
      int done_before = cpl_latency[p].size();
      if (i % 2 == 0) ins(p, vrf, FAM_V4, ip4(20, i, 0, 0), 24, 20'(i));
      else del(p, vrf, FAM_V4, ip4(20, i - 1, 0, 0), 24);
      wait_partition(p, 400000);
      if (cpl_latency[p].size() > done_before) latency.push_back(cpl_latency[p][$]);
      repeat ($urandom_range(20)) @(posedge clk);
    end
  endtask

  // The victim's median under the flood stays within twice its median
  // alone. No samples fail the check.
  function automatic void isolation_check(string what, int unloaded[$], int loaded[$]);
    int loaded_median = percentile(loaded, 50);
    int unloaded_median = percentile(unloaded, 50);
    bit met = loaded.size() != 0 && unloaded.size() != 0 && loaded_median >= 0 &&
        unloaded_median >= 0 && loaded_median <= 2 * unloaded_median;
    $display("MEASURE %s: loaded median %0d, unloaded median %0d, target at most twice (%s)", what,
             loaded_median, unloaded_median, target_text(met));
    if (!met) begin
      fail($sformatf("%s: victim median %0d cycles under the flood, %0d alone", what,
                     loaded_median, unloaded_median));
    end else begin
      pass();
    end
  endfunction

  task automatic test_isolation();
    int unloaded[$];
    int loaded[$];
    int extreme[$];
    int limit;
    int step_frames;
    start_test(6, 6);
    map_vrf(141, 1, 1'b1);
    map_vrf(142, 2, 1'b1);
    gen.traffic_vrfs = '{141, 142};
    traffic_on = 1'b1;

    reg_write(REG_MAX_WEIGHT, 16);
    reg_write(preg(1, P_WEIGHT), 16);
    reg_write(preg(2, P_WEIGHT), 16);
    victim_commands(2, 142, 30, unloaded);
    latency_report("victim alone, weights 16 and 16", unloaded);

    flood_on = 1'b1;
    fork
      flood(1, 141);
    join_none
    repeat (500) @(posedge clk);
    measure_start();
    victim_commands(2, 142, 30, loaded);
    void'(measure_stop("full rate while partition 1 floods"));
    lookup_targets("full rate while partition 1 floods");
    latency_report("victim under flood, weights 16 and 16", loaded);
    isolation_check("isolation", unloaded, loaded);

    // Extreme ratio: each victim command must finish within the grant bound
    // of the specification. C is taken as the longest unloaded command in
    // frames, which bounds the longest step.
    reg_write(REG_MAX_WEIGHT, 255);
    reg_write(preg(1, P_WEIGHT), 255);
    reg_write(preg(2, P_WEIGHT), 1);
    step_frames = (percentile(unloaded, 100) + FRAME - 1) / FRAME;
    limit = FRAME * (step_frames * (255 + step_frames) + step_frames) + percentile(unloaded, 100);
    victim_commands(2, 142, 4, extreme);
    latency_report("victim under flood, weights 255 and 1", extreme);
    foreach (extreme[i]) begin
      if (extreme[i] > limit) begin
        fail($sformatf(
             "weight 1 partition waited %0d cycles, grant bound gives %0d", extreme[i], limit));
      end
    end
    flood_on = 1'b0;
    wait_commands(400000);
    traffic_on = 1'b0;
    wait_lookups();
  endtask

  // A partition with weight 1 under MAX_WEIGHT 100, alone, is not held back.
  task automatic test_weight_idle();
    int base[$];
    int low [$];
    start_test();
    map_vrf(150, 3, 1'b1);
    reg_write(REG_MAX_WEIGHT, 1);
    reg_write(preg(3, P_WEIGHT), 1);
    victim_commands(3, 150, 30, base);
    latency_report("weight 1 of MAX_WEIGHT 1, alone", base);
    reg_write(REG_MAX_WEIGHT, 100);
    victim_commands(3, 150, 30, low);
    latency_report("weight 1 of MAX_WEIGHT 100, alone", low);
    if (percentile(low, 50) > 2 * percentile(base, 50)) begin
      fail($sformatf(
           "idle engine: weight 1 median %0d cycles against %0d at full weight",
           percentile(
               low, 50
           ),
           percentile(
               base, 50
           )
           ));
    end
  endtask

  // CAPACITY
  // Routes spread over every VRF, and the overflow table filled to its end.
  task automatic test_many_vrfs();
    start_test();
    for (int v = 0; v < VRFS; v++) if (v % PARTS != 0) map_vrf(v, v % PARTS, 1'b1);
    for (int v = 0; v < VRFS; v++) begin
      ins(v % PARTS, v, FAM_V4, ip4(10, v, 0, 0), 16, 20'(v), 1'b0);
      ins(v % PARTS, v, FAM_V6, 128'h2001_0db8 << 96 | 128'(v) << 80, 48, 20'(v), v % 4 == 3);
    end
    for (int p = 0; p < PARTS; p++) doorbell(p);
    wait_commands(400000);
    expect_status_count(ST_SUCCESS, 2 * VRFS);
    traffic_on = 1'b0;
    for (int v = 0; v < VRFS; v += 17) sweep('{v}, 2);
  endtask

  task automatic test_ovf_full();
    int unsigned capacity = CFG.ovf_entries;
    start_test(6, 6);
    for (int unsigned i = 0; i < capacity; i++) begin
      int unsigned vrf = i % 16;
      ins(0, vrf, FAM_V6, 128'h2001_0db8 << 96 | 128'(i), 128, 20'(i), i % 8 == 7);
    end
    doorbell(0);
    wait_commands(600000);
    ins(0, 3, FAM_V6, 128'hFE80 << 112, 80, 20'h1);
    ins(0, 5, FAM_V6, 128'h2001_0db8 << 96 | 128'd5, 128, 20'h2);  // replace still fits
    wait_commands();
    expect_status_count(ST_OVF_FULL, 1);
    del(0, 5, FAM_V6, 128'h2001_0db8 << 96 | 128'd5, 128);
    ins(0, 3, FAM_V6, 128'hFE80 << 112, 80, 20'h1);
    wait_commands();
    expect_status_count(ST_SUCCESS, capacity + 3);
    begin
      int unsigned vrfs[$];
      for (int v = 0; v < 16; v++) vrfs.push_back(v);
      sweep(vrfs, 2);
    end
  endtask

  // DISPATCH
  // "all" runs every test below in one simulation, each from its own reset.
  // Each test runs in its own process, started by its number, which keeps
  // every process small enough to compile quickly.
  string all_tests[$] = '{
      "regs",
      "lookup_empty",
      "lookup_default",
      "lookup_host32",
      "lookup_v6_64",
      "lookup_ovf",
      "lookup_adjacent",
      "lookup_all_ones",
      "lookup_nested",
      "lookup_rate",
      "cmd_basic",
      "cpl_full",
      "map",
      "ring_wrap",
      "axi_read_error",
      "axi_write_error",
      "cmd_latency",
      "reset",
      "weight_idle",
      "isolation",
      "many_vrfs",
      "ovf_full",
      "random",
      "ecc_lookup_single",
      "ecc_lookup_double",
      "counters",
      "counters_init",
      "counters_error",
      "ecc_lookup_stages",
      "ecc_command",
      "acct_cap",
      "acct_split",
      "acct_reservation",
      "scrub"
  };

  int unsigned test_go = 0;

  `include "hem_top_tree_tests.svh"
  `include "hem_top_walk_tests.svh"
  `include "hem_top_delete_tests.svh"

  initial
    forever begin
      wait (test_go == 1);
      test_regs();
      test_go = 0;
    end

  initial
    forever begin
      wait (test_go == 2);
      test_lookup_empty();
      test_go = 0;
    end

  initial
    forever begin
      wait (test_go == 3);
      test_lookup_default();
      test_go = 0;
    end

  initial
    forever begin
      wait (test_go == 4);
      test_lookup_host32();
      test_go = 0;
    end

  initial
    forever begin
      wait (test_go == 5);
      test_lookup_v6_64();
      test_go = 0;
    end

  initial
    forever begin
      wait (test_go == 6);
      test_lookup_ovf();
      test_go = 0;
    end

  initial
    forever begin
      wait (test_go == 7);
      test_lookup_adjacent();
      test_go = 0;
    end

  initial
    forever begin
      wait (test_go == 8);
      test_lookup_all_ones();
      test_go = 0;
    end

  initial
    forever begin
      wait (test_go == 9);
      test_lookup_nested();
      test_go = 0;
    end

  initial
    forever begin
      wait (test_go == 10);
      test_lookup_rate();
      test_go = 0;
    end

  initial
    forever begin
      wait (test_go == 11);
      test_cmd_basic();
      test_go = 0;
    end

  initial
    forever begin
      wait (test_go == 12);
      test_cpl_full();
      test_go = 0;
    end

  initial
    forever begin
      wait (test_go == 13);
      test_map();
      test_go = 0;
    end

  initial
    forever begin
      wait (test_go == 14);
      test_ring_wrap();
      test_go = 0;
    end

  initial
    forever begin
      wait (test_go == 15);
      test_axi_read_error();
      test_go = 0;
    end

  initial
    forever begin
      wait (test_go == 16);
      test_axi_write_error();
      test_go = 0;
    end

  initial
    forever begin
      wait (test_go == 17);
      test_cmd_latency();
      test_go = 0;
    end

  initial
    forever begin
      wait (test_go == 18);
      test_reset();
      test_go = 0;
    end

  initial
    forever begin
      wait (test_go == 19);
      test_weight_idle();
      test_go = 0;
    end

  initial
    forever begin
      wait (test_go == 20);
      test_isolation();
      test_go = 0;
    end

  initial
    forever begin
      wait (test_go == 21);
      test_many_vrfs();
      test_go = 0;
    end

  initial
    forever begin
      wait (test_go == 22);
      test_ovf_full();
      test_go = 0;
    end

  initial
    forever begin
      wait (test_go == 23);
      test_random();
      test_go = 0;
    end

  initial begin
    automatic int unsigned number = test_number("ecc_lookup_single");
    forever begin
      wait (test_go == number);
      test_ecc_lookup_single();
      test_go = 0;
    end
  end

  initial begin
    automatic int unsigned number = test_number("ecc_lookup_double");
    forever begin
      wait (test_go == number);
      test_ecc_lookup_double();
      test_go = 0;
    end
  end

  initial begin
    automatic int unsigned number = test_number("counters");
    forever begin
      wait (test_go == number);
      test_counters();
      test_go = 0;
    end
  end

  initial begin
    automatic int unsigned number = test_number("counters_init");
    forever begin
      wait (test_go == number);
      test_counters_init();
      test_go = 0;
    end
  end

  initial begin
    automatic int unsigned number = test_number("counters_error");
    forever begin
      wait (test_go == number);
      test_counters_error();
      test_go = 0;
    end
  end

  initial begin
    automatic int unsigned number = test_number("ecc_lookup_stages");
    forever begin
      wait (test_go == number);
      test_ecc_lookup_stages();
      test_go = 0;
    end
  end

  initial begin
    automatic int unsigned number = test_number("ecc_command");
    forever begin
      wait (test_go == number);
      test_ecc_command();
      test_go = 0;
    end
  end

  initial begin
    automatic int unsigned number = test_number("acct_cap");
    forever begin
      wait (test_go == number);
      test_acct_cap();
      test_go = 0;
    end
  end

  initial begin
    automatic int unsigned number = test_number("acct_split");
    forever begin
      wait (test_go == number);
      test_acct_split();
      test_go = 0;
    end
  end

  initial begin
    automatic int unsigned number = test_number("acct_reservation");
    forever begin
      wait (test_go == number);
      test_acct_reservation();
      test_go = 0;
    end
  end

  initial begin
    automatic int unsigned number = test_number("scrub");
    forever begin
      wait (test_go == number);
      test_scrub();
      test_go = 0;
    end
  end

  // Settings and measurements go back to their defaults before each test.
  function automatic void test_defaults();
    traffic_on = 1'b0;
    gen.traffic_vrfs.delete();
    lane_gap_pct = '{0, 0};
    u_mem.set_backpressure(100, 2, 2);
    u_mem.plusarg_settings();
    u_mem.read_err_armed = 1'b0;
    u_mem.beat_err_armed = 1'b0;
    id_check_on = 1'b0;
    id_shared = 0;
    u_mem.write_err_armed = 1'b0;
    u_axil.delay_pct = 30;
    flood_on = 1'b0;
    index_upper = '0;
    foreach (status_count[s]) status_count[s] = 0;
    insert_latency.delete();
    insert_engine.delete();
    delete_latency.delete();
    delete_engine.delete();
    for (int p = 0; p < PARTS; p++) begin
      cpl_latency[p].delete();
      engine_latency[p].delete();
    end
    read_errors_seen = 0;
    write_errors_seen = 0;
    tree_test_defaults();
    walk_test_defaults();
  endfunction

  task automatic run_one(string name);
    longint unsigned start = cyc;
    int unsigned errors_before = errors;
    $display("=== %s", name);
    test_defaults();
    test_go = 0;
    foreach (all_tests[i]) if (all_tests[i] == name) test_go = i + 1;
    foreach (tree_tests[i]) if (tree_tests[i] == name) test_go = TREE_TEST_BASE + i + 1;
    foreach (walk_tests[i]) if (walk_tests[i] == name) test_go = WALK_TEST_BASE + i + 1;
    foreach (delete_tests[i]) if (delete_tests[i] == name) test_go = DELETE_TEST_BASE + i + 1;
    if (ecc_maint_number(name) != 0) test_go = ecc_maint_number(name);
    if (refusal_number(name) != 0) test_go = refusal_number(name);
    if (cov_number(name) != 0) test_go = cov_number(name);
    if (review_number(name) != 0) test_go = review_number(name);
    if (update_number(name) != 0) test_go = update_number(name);
    if (host_number(name) != 0) test_go = host_number(name);
    if (check_number(name) != 0) test_go = check_number(name);
    if (field_number(name) != 0) test_go = field_number(name);
    if (race_number(name) != 0) test_go = race_number(name);
    if (test_go == 0) finish_fail({"unknown test ", name});
    wait (test_go == 0);
    final_checks();
    $display("=== %s: %s, %0d cycles", name, (errors == errors_before) ? "passed" : "FAILED",
             cyc - start);
  endtask

  // End of test: nothing outstanding, no protocol error.
  task automatic final_checks();
    traffic_on = 1'b0;
    wait_lookups();
    repeat (LATENCY + 2) @(posedge clk);
    if (expected[0].size() != 0 || expected[1].size() != 0) fail("lookups outstanding at the end");
    for (int p = 0; p < PARTS; p++) begin
      if (submitted[p].size() != 0) begin
        fail($sformatf("partition %0d: %0d commands without completion", p, submitted[p].size()));
      end
    end
    if (u_mem.protocol_errors != 0)
      fail($sformatf("%0d AXI4 protocol errors", u_mem.protocol_errors));
    if (u_axil.errors != 0) fail($sformatf("%0d AXI4-Lite errors", u_axil.errors));
    $display("lookups checked: %0d", lookups_checked);
    status_report();
  endtask
