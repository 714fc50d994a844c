  // HELPERS
  function automatic logic [KEY_W-1:0] ip4(int unsigned a, int unsigned b, int unsigned c,
                                           int unsigned d);
    return {96'd0, 8'(a), 8'(b), 8'(c), 8'(d)};
  endfunction

  // Checks the model against a hand-worked answer
  function automatic void expect_model(int unsigned vrf, logic family, logic [KEY_W-1:0] key,
                                       hem_rsp_status_e status, int unsigned len,
                                       logic [NH_W-1:0] next_hop);
    answer_t want = '{status: status, length: LEN_W'(len), next_hop: next_hop};
    answer_t got = model.lookup(vrf, family, key);
    if (got != want) begin
      fail($sformatf(
           "model: vrf %0d key %032h gives %s, worked answer %s",
           vrf,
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
           "%0d completions with status %0d, expected %0d", status_count[status], status, count));
    end else begin
      pass();
    end
  endfunction

  // The host driver waits after the last completion for the last write wave
  // to pass the memories, as the top-level testbench does.
  task automatic settle_waves();
    repeat (off_stage(CFG.stages)) @(posedge clk);
  endtask

  // RESET AND INIT
  // The netlist starts from unknown values, so reset is held for several
  // cycles before init is awaited. The control outputs must be known at the
  // end of reset and stay known from the first cycle after it.
  // Init is polled every 250 cycles, so a short init still gets a few polls.
  localparam int unsigned INIT_WAIT = (3 * INIT_CYCLES > 2000) ? 3 * INIT_CYCLES : 2000;

  task automatic reset_and_init();
    logic [31:0] status;
    longint unsigned start;
    repeat (8) @(posedge clk);
    expect_controls_known("in reset");
    #3;
    rst_n = 1'b1;
    @(posedge clk);
    expect_controls_known("first cycle after reset");
    known_watch = 1'b1;
    start = cyc;
    forever begin
      reg_read(REG_STATUS, status);
      kick();
      if (status[0] === 1'b1) break;
      if (cyc - start > INIT_WAIT) finish_fail("STATUS.INIT_DONE never set");
      repeat (250) @(posedge clk);
    end
    while (!init_seen) begin
      @(posedge clk);
      if (cyc - start > INIT_WAIT) finish_fail("lanes never became ready after init");
    end
    note($sformatf(
         "init done, lanes ready %0d cycles after reset", first_ready_cycle - release_cycle));
  endtask

  // TEST
  // Routes of both families in two partitions are inserted and deleted with
  // random lookups running on both lanes, and every table is swept on both
  // lanes after each step.
  task automatic gate_test();
    int unsigned vrfs[$] = '{80, 81};

    reset_and_init();
    reg_write(REG_MAX_WEIGHT, 1);
    for (int p = 0; p < PARTS; p++) ring_setup(p, 5, 5);
    start_pollers();

    // VRF 81 moves to partition 1
    if (!model.map_write(81, 1, 1'b0)) fail("model refuses the map of vrf 81");
    reg_write(REG_MAP_VRF, 81);
    reg_write(REG_MAP_PARTITION, 1);
    reg_expect(REG_MAP_PARTITION, 1, 32'hF, "MAP_PARTITION of vrf 81");

    // Inserts
    gen.traffic_vrfs = vrfs;
    traffic_on = 1'b1;
    ins(0, 80, FAM_V4, ip4(192, 168, 0, 0), 16, 20'h0C0A8);
    ins(0, 80, FAM_V4, ip4(192, 168, 10, 0), 24, 20'h0C0AA);
    ins(0, 80, FAM_V6, {32'h2001_0DB8, 96'd0}, 32, 20'h06DB8);
    ins(1, 81, FAM_V4, ip4(10, 0, 0, 0), 8, 20'h0A000);
    ins(1, 81, FAM_V6, 128'd0, 0, 20'h00600);
    wait_commands();
    traffic_on = 1'b0;
    sweep(vrfs, 16);
    expect_model(80, FAM_V4, ip4(192, 168, 10, 7), RSP_HIT, 24, 20'h0C0AA);
    expect_model(81, FAM_V6, {32'h2001_0DB8, 96'd5}, RSP_DEFAULT, 0, 20'h00600);

    // Deletes, one of an absent route
    traffic_on = 1'b1;
    del(0, 80, FAM_V4, ip4(192, 168, 10, 0), 24);
    del(1, 81, FAM_V4, ip4(10, 0, 0, 0), 8);
    del(1, 81, FAM_V4, ip4(10, 0, 0, 0), 8);
    wait_commands();
    traffic_on = 1'b0;
    sweep(vrfs, 16);
    expect_model(80, FAM_V4, ip4(192, 168, 10, 7), RSP_HIT, 16, 20'h0C0A8);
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
