  // PROOF-SIZE TEST
  // The same steps as gate_test on the proof configuration: four VRFs, two
  // partitions and 8-bit tree keys. IPv4 prefixes repeat their top octet in
  // the low one, which the proof-size block keys on, and are at most 8 bits
  // long. IPv6 routes of up to 8 bits go to the trees and those of 9 to 16
  // bits to the overflow table.
  task automatic gate_proof_test();
    int unsigned vrfs[$] = '{2, 3};

    reset_and_init();
    reg_write(REG_MAX_WEIGHT, 1);
    for (int p = 0; p < PARTS; p++) ring_setup(p, 5, 5);
    start_pollers();

    // VRF 3 moves to partition 1
    if (!model.map_write(3, 1, 1'b0)) fail("model refuses the map of vrf 3");
    reg_write(REG_MAP_VRF, 3);
    reg_write(REG_MAP_PARTITION, 1);
    reg_expect(REG_MAP_PARTITION, 1, 32'hF, "MAP_PARTITION of vrf 3");

    // Inserts
    gen.traffic_vrfs = vrfs;
    traffic_on = 1'b1;
    ins(0, 2, FAM_V4, ip4(192, 0, 0, 192), 2, 20'h0C000);
    ins(0, 2, FAM_V4, ip4(200, 0, 0, 200), 5, 20'h0C800);
    ins(0, 2, FAM_V6, {16'hA5C0, 112'd0}, 12, 20'h06A5C);
    ins(1, 3, FAM_V4, ip4(10, 0, 0, 10), 7, 20'h00A00);
    ins(1, 3, FAM_V6, 128'd0, 0, 20'h00600);
    wait_commands();
    traffic_on = 1'b0;
    sweep(vrfs, 16);
    expect_model(2, FAM_V4, ip4(203, 1, 2, 203), RSP_HIT, 5, 20'h0C800);
    expect_model(2, FAM_V6, {16'hA5CF, 112'd9}, RSP_HIT, 12, 20'h06A5C);
    expect_model(3, FAM_V6, {16'hA5C0, 112'd5}, RSP_DEFAULT, 0, 20'h00600);

    // Deletes, one of an absent route
    traffic_on = 1'b1;
    del(0, 2, FAM_V4, ip4(200, 0, 0, 200), 5);
    del(1, 3, FAM_V4, ip4(10, 0, 0, 10), 7);
    del(1, 3, FAM_V4, ip4(10, 0, 0, 10), 7);
    wait_commands();
    traffic_on = 1'b0;
    sweep(vrfs, 16);
    expect_model(2, FAM_V4, ip4(203, 1, 2, 203), RSP_HIT, 2, 20'h0C000);
    expect_model(3, FAM_V4, ip4(10, 0, 0, 10), RSP_MISS, 0, 20'h00000);
    expect_status_count(ST_SUCCESS, 7);
    expect_status_count(ST_NOT_FOUND, 1);

    // End: nothing outstanding, no protocol error
    wait_lookups();
    repeat (LATENCY + 2) @(posedge clk);
    for (int p = 0; p < PARTS; p++) begin
      if (submitted[p].size() != 0)
        fail($sformatf("partition %0d: commands without completion", p));
    end
    if (u_mem.protocol_errors != 0)
      fail($sformatf("%0d AXI4 protocol errors", u_mem.protocol_errors));
    if (u_axil.errors != 0) fail($sformatf("%0d AXI4-Lite errors", u_axil.errors));
    if (lookups_checked < 100) fail($sformatf("only %0d lookups checked", lookups_checked));
    known_watch_end();
    note($sformatf("lookups checked: %0d", lookups_checked));
  endtask
