  // REFUSED MAP AND ACCOUNT WRITES
  localparam int unsigned REFUSAL_TEST_BASE = 5000;

  string refusal_tests[$] = '{"map_range", "map_walk", "acct_refused"};

  // Dispatch number of a test of this list, 0 when it is not one
  function automatic int unsigned refusal_number(string name);
    foreach (refusal_tests[i]) if (refusal_tests[i] == name) return REFUSAL_TEST_BASE + i + 1;
    return 0;
  endfunction

  // A map write that must be refused, judged by MAP_STATUS, the interrupt
  // status and the partition read back for an in-range VRF.
  task automatic map_refused(int unsigned vrf, int unsigned partition, string what);
    logic [31:0] data;
    reg_write(REG_IRQ_STATUS, IRQ_MAP_REFUSED);
    reg_write(REG_MAP_VRF, vrf);
    reg_write(REG_MAP_PARTITION, partition);
    reg_read(REG_MAP_STATUS, data);
    if (data[1] != 1'b1) fail($sformatf("%s: MAP_STATUS 0x%08h, expected REFUSED", what, data));
    else pass();
    reg_expect(REG_IRQ_STATUS, IRQ_MAP_REFUSED, IRQ_MAP_REFUSED, {what, ": IRQ_STATUS.MAP_REFUSED"});
    reg_expect(REG_MAP_PARTITION, (vrf < VRFS) ? model.partition_of[vrf] : 0, 32'hF, {
               what, ": MAP_PARTITION read back"});
  endtask

  // A VRF at or above the configured number, or a partition at or above
  // it, is refused and changes nothing. The VRFs keep serving their own
  // partition's commands, and a later map write in range is taken.
  task automatic test_map_range();
    start_test();
    gen.traffic_vrfs = '{40, 41};
    traffic_on = 1'b1;

    map_refused(VRFS, 1, $sformatf("vrf %0d", VRFS));
    map_refused(VRFS + 44, 2, $sformatf("vrf %0d", VRFS + 44));
    map_refused(2 ** VRF_W - 1, 0, $sformatf("vrf %0d", 2 ** VRF_W - 1));
    map_refused(40, PARTS, $sformatf("vrf 40 to partition %0d", PARTS));
    map_refused(41, 2 ** PART_W - 1, $sformatf("vrf 41 to partition %0d", 2 ** PART_W - 1));

    ins(0, 40, FAM_V4, ip4(10, 40, 0, 0), 16, 20'h40010);
    ins(0, 41, FAM_V6, 128'h2001_0db8_0041 << 80, 48, 20'h41048);
    wait_commands();
    del(0, 40, FAM_V4, ip4(10, 40, 0, 0), 16);
    del(0, 41, FAM_V6, 128'h2001_0db8_0041 << 80, 48);
    wait_commands();
    map_vrf(40, 3, 1'b1);
    ins(3, 40, FAM_V4, ip4(10, 40, 0, 0), 16, 20'h40011);
    wait_commands();
    traffic_on = 1'b0;
    sweep('{40, 41}, 4);
  endtask

  // Map writes for a VRF whose covering inserts and deletes walk in chunks
  // of one frame, while a second partition runs a timed stream, so that the
  // walk is suspended between its chunks. Every write is refused, whether it
  // meets the command queued, running or suspended, and the walks end as
  // the model has them.
  bit map_spin_on;
  bit map_spin_busy;
  int unsigned map_spins;

  task automatic map_spin(int unsigned vrf, int unsigned partition);
    map_spin_busy = 1'b1;
    map_spins = 0;
    while (map_spin_on) begin
      map_vrf(vrf, partition, 1'b0);
      map_spins++;
      repeat ($urandom_range(8)) @(posedge clk);
    end
    map_spin_busy = 1'b0;
  endtask

  task automatic test_map_walk();
    int unsigned count = 150;
    int unsigned vrf = 90;
    int unsigned cycles;
    hem_cmd_t batch[$];
    start_test(8, 8);
    map_vrf(vrf, 1, 1'b1);
    map_vrf(91, 2, 1'b1);
    gen.traffic_vrfs = '{vrf, 91};
    hot(cmd4(OP_INSERT, vrf, {walk_top, 24'h00_0000}, 8));
    hot(cmd6(OP_INSERT, vrf, {walk_top6, 32'h0}, 32));
    walk_traffic_on = 1'b1;
    populate4(1, vrf, walk_top, count);
    populate6(1, vrf, walk_top6, count);
    set_chunk(1);

    batch = '{
        cmd4(OP_INSERT, vrf, {walk_top, 24'h00_0000}, 8, 20'h90008),
        cmd6(OP_INSERT, vrf, {walk_top6, 32'h0}, 32, 20'h90032),
        cmd4(OP_DELETE, vrf, {walk_top, 24'h00_0000}, 8),
        cmd6(OP_DELETE, vrf, {walk_top6, 32'h0}, 32)
    };
    map_spin_on   = 1'b1;
    map_spin_busy = 1'b1;
    fork
      map_spin(vrf, 2);
    join_none
    batch_with_streams(1, batch, '{2}, '{91}, cycles);
    map_spin_on = 1'b0;
    wait (!map_spin_busy);
    $display("MEASURE map walk: %0d refused map writes during %0d cycles of walks", map_spins,
             cycles);
    if (map_spins < 10) fail($sformatf("only %0d map writes met the walks", map_spins));
    else pass();
    check_table(vrf, FAM_V4);
    check_table(vrf, FAM_V6);
    walk_traffic_on = 1'b0;
    walk_sweep('{vrf}, 16);
  endtask

  // Cap writes below the reservation, and cap and reservation writes naming
  // a partition or a class outside the configuration, are refused and keep
  // the old value. Commands of the partition then run on the accounts left.
  task automatic test_acct_refused();
    int unsigned leaf_depth = depth(CFG, FAM_V4, CFG.stages - 1);
    start_test();
    map_vrf(44, 1, 1'b1);
    acct_write(1, LEAF4, REG_ACCOUNT_RESERVATION, 8, 1'b0);
    acct_write(1, LEAF4, REG_ACCOUNT_CAP, 4, 1'b1);
    acct_write(1, LEAF4, REG_ACCOUNT_CAP, 7, 1'b1);
    acct_write(1, LEAF4, REG_ACCOUNT_CAP, 8, 1'b0);
    acct_write(PARTS, LEAF4, REG_ACCOUNT_CAP, 10, 1'b1);
    acct_write(15, LEAF4, REG_ACCOUNT_RESERVATION, 1, 1'b1);
    acct_write(1, NUM_CLASSES, REG_ACCOUNT_CAP, 10, 1'b1);
    acct_write(1, 31, REG_ACCOUNT_RESERVATION, 1, 1'b1);
    expect_used(1, LEAF4, 0, "after the refused writes");

    ins(1, 44, FAM_V4, ip4(10, 44, 0, 0), 16, 20'h44016);
    wait_commands();
    expect_used(1, LEAF4, 1, "after an insert into a new VRF");
    del(1, 44, FAM_V4, ip4(10, 44, 0, 0), 16);
    wait_commands();
    drain_deferred(LEAF4);
    acct_write(1, LEAF4, REG_ACCOUNT_CAP, leaf_depth, 1'b0);
    acct_write(1, LEAF4, REG_ACCOUNT_RESERVATION, 0, 1'b0);
    sweep('{44}, 4);
  endtask

  // DISPATCH
  initial
    forever begin
      wait (test_go == REFUSAL_TEST_BASE + 1);
      test_map_range();
      test_go = 0;
    end

  initial
    forever begin
      wait (test_go == REFUSAL_TEST_BASE + 2);
      test_map_walk();
      test_go = 0;
    end

  initial
    forever begin
      wait (test_go == REFUSAL_TEST_BASE + 3);
      test_acct_refused();
      test_go = 0;
    end
