  // REGISTER FIELDS
  localparam int unsigned FIELD_TEST_BASE = 11000;
  localparam logic [31:0] FIELD_PATTERN = 32'h5A5A_5A5A;
  localparam logic [31:0] FIELD_VALUE = 32'hA5A5_A5A5;
  localparam int unsigned FIELD_OVF_CLASS = 16;
  localparam int unsigned FIELD_WINDOW = 160;  // completions of the weight measurement
  localparam real FIELD_RATIO_LOW = 2.5;  // weights 3 and 1 with steps of equal cost
  localparam real FIELD_RATIO_HIGH = 3.5;

  string field_tests[$] = '{"acct_field_bits", "reg_fields", "reg_fields_ecc"};

  // Dispatch number of a test of this list, 0 when it is not one
  function automatic int unsigned field_number(string name);
    foreach (field_tests[i]) if (field_tests[i] == name) return FIELD_TEST_BASE + i + 1;
    return 0;
  endfunction

  function automatic logic [31:0] strobe_bits(logic [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  // Writes a word and checks the whole register read back
  task automatic field_write(int unsigned addr, logic [31:0] word, logic [3:0] strb,
                             logic [31:0] value, string name);
    reg_write(addr, word, strb);
    reg_expect(addr, value, '1, $sformatf("%s written 0x%08h with strobes %4b", name, word, strb));
  endtask

  // All ones, then the word in two halves by strobe
  task automatic field_halves(int unsigned addr, logic [31:0] word, logic [31:0] value,
                              string name);
    reg_write(addr, 32'hFFFF_FFFF);
    reg_write(addr, word, 4'b0011);
    field_write(addr, word, 4'b1100, value, name);
  endtask

  // All ones, then a pattern one byte at a time, then a value with every
  // bit outside the fields set. Only the field bits of the strobed byte
  // may change.
  task automatic field_sweep(int unsigned addr, logic [31:0] mask, string name);
    logic [31:0] value = mask;
    logic [31:0] word = (FIELD_PATTERN & mask) | ~mask;
    field_write(addr, 32'hFFFF_FFFF, 4'hF, mask, name);
    for (int b = 0; b < 4; b++) begin
      logic [3:0] strb = 4'(1 << b);
      value = (value & ~strobe_bits(strb)) | (word & strobe_bits(strb) & mask);
      field_write(addr, word, strb, value, name);
    end
    field_write(addr, (FIELD_VALUE & mask) | ~mask, 4'hF, FIELD_VALUE & mask, name);
  endtask

  // A reservation or cap write, judged by the refusal flag, the interrupt
  // status and the value read back
  task automatic acct_field_write(int unsigned offset, logic [31:0] word, logic [3:0] strb,
                                  bit refused, int unsigned value, string name);
    string what = $sformatf("%s written 0x%08h with strobes %4b", name, word, strb);
    reg_write(REG_IRQ_STATUS, IRQ_RESV_REFUSED);
    reg_write(offset, word, strb);
    reg_expect(REG_ACCOUNT_STATUS, 32'(refused), '1, {what, ": ACCT_STATUS"});
    reg_expect(REG_IRQ_STATUS, refused ? IRQ_RESV_REFUSED : 32'h0, IRQ_RESV_REFUSED, {
               what, ": IRQ_STATUS.RESV_REFUSED"});
    reg_expect(offset, value, '1, what);
  endtask

  function automatic void field_leftover();
    if (special_status.num() != 0) begin
      fail($sformatf("%0d predicted completions never seen", special_status.num()));
    end
  endfunction

  // ACCOUNT VALUES ABOVE BIT 16
  // Partition 1 in the class of the IPv4 leaves, from a block whose
  // registers all hold their reset values.
  task automatic test_acct_field_bits();
    int unsigned leaf_depth = depth(CFG, FAM_V4, CFG.stages - 1);
    int unsigned pool_edge = leaf_depth - MAINTENANCE_RESERVE - 5;
    hem_cmd_t cmd;
    apply_reset();
    wait_init();

    reg_write(REG_ACCOUNT_SELECT, 32'h0000_0F01);
    reg_write(REG_ACCOUNT_RESERVATION, 32'h0002_0005);
    reg_expect(REG_ACCOUNT_STATUS, 32'h0, '1, "ACCT_STATUS after ACCT_RESERVATION = 0x00020005");
    reg_expect(REG_IRQ_STATUS, 32'h0, '1, "IRQ_STATUS after ACCT_RESERVATION = 0x00020005");
    reg_expect(REG_ACCOUNT_RESERVATION, 32'd5, '1, "ACCT_RESERVATION written 0x00020005");
    reg_write(REG_ACCOUNT_CAP, 32'h0004_0007);
    reg_expect(REG_ACCOUNT_STATUS, 32'h0, '1, "ACCT_STATUS after ACCT_CAP = 0x00040007");
    reg_expect(REG_IRQ_STATUS, 32'h0, '1, "IRQ_STATUS after ACCT_CAP = 0x00040007");
    reg_expect(REG_ACCOUNT_CAP, 32'd7, '1, "ACCT_CAP written 0x00040007");

    // Later writes are judged against the stored 5 and 7
    acct_field_write(REG_ACCOUNT_CAP, 32'hFFFE_0004, 4'hF, 1'b1, 7,
                     "cap 4 under a reservation of 5");
    acct_field_write(REG_ACCOUNT_RESERVATION, 32'h7FFE_0008, 4'hF, 1'b1, 5,
                     "reservation 8 above a cap of 7");
    acct_write(2, LEAF4, REG_ACCOUNT_RESERVATION, pool_edge + 1, 1'b1);
    acct_write(2, LEAF4, REG_ACCOUNT_RESERVATION, pool_edge, 1'b0);
    acct_write(2, LEAF4, REG_ACCOUNT_RESERVATION, 0, 1'b0);
    acct_select(1, LEAF4);

    // Data bits above 16, and bytes without their strobe
    acct_field_write(REG_ACCOUNT_RESERVATION, 32'h8000_0003, 4'hF, 1'b0, 3, "reservation");
    acct_field_write(REG_ACCOUNT_RESERVATION, 32'hFFFE_FFFF, 4'b0100, 1'b0, 3, "reservation");
    acct_field_write(REG_ACCOUNT_CAP, 32'hFFFE_FFFF, 4'b0100, 1'b0, 7, "cap");
    acct_field_write(REG_ACCOUNT_RESERVATION, 32'hFFFF_FF04, 4'b0001, 1'b0, 4, "reservation");
    acct_field_write(REG_ACCOUNT_RESERVATION, 32'hFFFF_FF03, 4'b0001, 1'b0, 3, "reservation");
    acct_field_write(REG_ACCOUNT_CAP, 32'hFFFF_FFFF, 4'b1000, 1'b0, 7, "cap");

    // Bit 16 belongs to the field: 65,539 is above the class depth, and a
    // cap above the depth is stored as the depth
    acct_field_write(REG_ACCOUNT_RESERVATION, 32'h0001_0000, 4'b0100, 1'b1, 3, "reservation");
    acct_field_write(REG_ACCOUNT_CAP, 32'h0001_0000, 4'b0100, 1'b0, leaf_depth, "cap");
    acct_field_write(REG_ACCOUNT_CAP, 32'hFFFE_0007, 4'hF, 1'b0, 7, "cap");

    // The cap of 7 holds partition 1 to seven leaf words, one per new VRF
    for (int p = 0; p < PARTS; p++) ring_setup(p, 5, 5);
    start_pollers();
    for (int v = 0; v < 9; v++) map_vrf(200 + v, 1, 1'b1);
    for (int v = 0; v < 9; v++) begin
      cmd = new_vrf_insert(200 + v);
      if (v >= 7) expect_status(cmd, ST_CAP_EXCEEDED);
      submit(1, cmd);
    end
    wait_commands();
    expect_used(1, LEAF4, 7, "partition 1 at its cap of 7");
    sweep('{200, 206, 207, 208});
    field_leftover();
  endtask

  // EVERY WRITABLE REGISTER

  // A ring set up with ones in every bit outside the fields of each word,
  // each word written in halves by strobe
  task automatic field_ring(int unsigned p, int unsigned cmd_log2, int unsigned cpl_log2,
                            int unsigned weight);
    // The poller is held off while a used ring is cleared, or it would read
    // the cleared entries against the old phase.
    ring_on[p] = 1'b0;
    ring_setup(p, cmd_log2, cpl_log2, weight);
    field_write(preg(p, P_CTRL), 32'hFFFF_FFFC, 4'hF, 32'h0, "CTRL");
    field_halves(preg(p, P_CMD_BASE_LO), cmd_base[p][31:0] | 32'h1F, cmd_base[p][31:0],
                 "CMD_BASE_LO");
    field_halves(preg(p, P_CMD_BASE_HI), cmd_base[p][63:32], cmd_base[p][63:32], "CMD_BASE_HI");
    field_halves(preg(p, P_CMD_SIZE), 32'hFFFF_FFF0 | cmd_log2, cmd_log2, "CMD_SIZE");
    field_halves(preg(p, P_CPL_BASE_LO), cpl_base[p][31:0] | 32'hF, cpl_base[p][31:0],
                 "CPL_BASE_LO");
    field_halves(preg(p, P_CPL_BASE_HI), cpl_base[p][63:32], cpl_base[p][63:32], "CPL_BASE_HI");
    field_halves(preg(p, P_CPL_SIZE), 32'hFFFF_FFF0 | cpl_log2, cpl_log2, "CPL_SIZE");
    field_halves(preg(p, P_CMD_PROD), 32'hFFFF_0000, 32'h0, "CMD_PROD");
    field_halves(preg(p, P_CPL_CONS), 32'hFFFF_0000, 32'h0, "CPL_CONS");
    field_halves(preg(p, P_WEIGHT), 32'hFFFF_FF00 | weight, weight, "WEIGHT");
    field_write(preg(p, P_CTRL), 32'hFFFF_FFFD, 4'hF, 32'h1, "CTRL");
  endtask

  // A map write of an empty VRF with ones outside both fields
  task automatic field_map(int unsigned vrf, int unsigned partition);
    if (!model.map_write(vrf, partition, 1'b0)) begin
      fail($sformatf("test plan: vrf %0d is not free to map", vrf));
    end
    field_write(REG_MAP_VRF, 32'hFFFF_F000 | vrf, 4'hF, vrf, "MAP_VRF");
    reg_write(REG_MAP_PARTITION, 32'hFFFF_FFF0 | partition);
    reg_expect(REG_MAP_STATUS, 32'h0, '1, $sformatf(
               "MAP_STATUS after MAP_PARTITION = 0x%08h", 32'hFFFF_FFF0 | partition));
    reg_expect(REG_MAP_PARTITION, partition, '1, $sformatf("MAP_PARTITION of vrf %0d", vrf));
  endtask

  task automatic snapshot_registers(output vrf_counts_t seen);
    logic [31:0] data[6];
    reg_read(REG_CTR_HIT_LO, data[0]);
    reg_read(REG_CTR_HIT_HI, data[1]);
    reg_read(REG_CTR_MISS_LO, data[2]);
    reg_read(REG_CTR_MISS_HI, data[3]);
    reg_read(REG_CTR_ERROR_LO, data[4]);
    reg_read(REG_CTR_ERROR_HI, data[5]);
    seen = '{hit: {data[1][15:0], data[0]}, miss: {data[3][15:0], data[2]},
             error: {data[5][15:0], data[4]}};
  endtask

  task automatic expect_irq_line(bit level, string when);
    if (irq != level) fail($sformatf("%s: irq_o %0d, expected %0d", when, irq, level));
    else pass();
  endtask

  task automatic test_reg_fields();
    int unsigned read_only[$] = '{
        'h000, 'h004, 'h008, 'h00C, 'h028, 'h02C, 'h04C, 'h050, 'h054, 'h058, 'h064, 'h068,
        'h07C, 'h084, 'h088, 'h08C, 'h090, 'h094, 'h098, 'h09C, 'h0A8, 'h0AC, 'h0B0, 'h0B4,
        'h0B8, 'h0BC
    };
    int unsigned ring_read_only[$] = '{P_CMD_CONS, P_CPL_PROD, P_STATUS};
    int unsigned leaf_depth = depth(CFG, FAM_V4, CFG.stages - 1);
    int unsigned vrfs[$] = '{40, 41, 42, 43};
    logic [31:0] data;
    logic [31:0] value_read;
    vrf_counts_t seen;
    vrf_counts_t again;
    int unsigned base[PARTS];
    int unsigned done[PARTS];
    longint unsigned start;
    real ratio;

    apply_reset();
    wait_init();

    // Read-only registers ignore writes
    for (int p = 0; p < PARTS; p++) begin
      foreach (ring_read_only[i]) read_only.push_back(preg(p, ring_read_only[i]));
    end
    foreach (read_only[i]) begin
      reg_read(read_only[i], value_read);
      reg_write(read_only[i], 32'hFFFF_FFFF);
      reg_expect(read_only[i], value_read, '1, $sformatf("read-only 0x%03h written with ones",
                                                     read_only[i]));
    end


    // Read-back of every plain field
    field_sweep(REG_IRQ_ENABLE, 32'h7F, "IRQ_ENABLE");
    field_sweep(REG_MAX_WEIGHT, 32'hFF, "MAX_WEIGHT");
    field_sweep(REG_SCRUB_PERIOD, 32'hFF, "SCRUB_PERIOD");
    field_sweep(REG_MAP_VRF, 32'hFFF, "MAP_VRF");
    field_sweep(REG_ACCOUNT_SELECT, 32'h1F0F, "ACCT_SELECT");
    field_sweep(REG_FAULT_VRF, 32'hFFF, "FAULT_VRF");
    field_sweep(REG_CTR_VRF, 32'hFFF, "CTR_VRF");
    field_sweep(REG_WALK_CHUNK, 32'hFF, "WALK_CHUNK");
    field_write(REG_MAX_WEIGHT, 32'h0000_1234, 4'hF, 32'h34, "MAX_WEIGHT");
    field_write(REG_MAP_VRF, 32'hFFFF_0003, 4'hF, 32'h3, "MAP_VRF");
    field_write(REG_SCRUB_PERIOD, 32'hFFFF_FF01, 4'hF, 32'h2, "SCRUB_PERIOD");
    field_write(REG_SCRUB_PERIOD, 32'hFFFF_FF00, 4'hF, 32'h0, "SCRUB_PERIOD");
    field_write(REG_WALK_CHUNK, 32'hFFFF_FF00, 4'hF, 32'h0, "WALK_CHUNK");
    field_write(REG_SCRUB_CTRL, 32'hFFFF_FFFC, 4'hF, 32'h0, "SCRUB_CTRL");
    field_write(REG_SCRUB_CTRL, 32'hFFFF_FFFE, 4'hF, 32'h0, "SCRUB_CTRL");
    field_write(REG_SCRUB_CTRL, 32'h0000_0001, 4'b1110, 32'h0, "SCRUB_CTRL");
    field_write(REG_CTR_CTRL, 32'hFFFF_FFFC, 4'hF, 32'h0, "CTR_CTRL");
    field_write(REG_IRQ_STATUS, 32'hFFFF_FF80, 4'hF, 32'h0, "IRQ_STATUS");
    for (int p = 0; p < PARTS; p++) begin
      field_sweep(preg(p, P_CMD_BASE_LO), 32'hFFFF_FFE0, "CMD_BASE_LO");
      field_sweep(preg(p, P_CMD_BASE_HI), 32'hFFFF_FFFF, "CMD_BASE_HI");
      field_sweep(preg(p, P_CMD_SIZE), 32'hF, "CMD_SIZE");
      field_sweep(preg(p, P_CPL_BASE_LO), 32'hFFFF_FFF0, "CPL_BASE_LO");
      field_sweep(preg(p, P_CPL_BASE_HI), 32'hFFFF_FFFF, "CPL_BASE_HI");
      field_sweep(preg(p, P_CPL_SIZE), 32'hF, "CPL_SIZE");
      field_sweep(preg(p, P_WEIGHT), 32'hFF, "WEIGHT");

      // An index is taken modulo the ring size
      field_write(preg(p, P_CMD_SIZE), 32'hFFFF_FFFF, 4'hF, 32'hF, "CMD_SIZE");
      field_write(preg(p, P_CMD_PROD), 32'hFFFF_ABCD, 4'hF, 32'h2BCD, "CMD_PROD");
      field_write(preg(p, P_CMD_SIZE), 32'hFFFF_FFF5, 4'hF, 32'h5, "CMD_SIZE");
      field_write(preg(p, P_CMD_PROD), 32'hFFFF_1234, 4'hF, 32'h14, "CMD_PROD");
      field_write(preg(p, P_CMD_PROD), 32'hFFFF_FF07, 4'b0001, 32'h7, "CMD_PROD");
      field_write(preg(p, P_CMD_PROD), 32'hFFFF_FFFF, 4'b1110, 32'h7, "CMD_PROD");
      field_write(preg(p, P_CPL_SIZE), 32'hFFFF_FFFF, 4'hF, 32'hF, "CPL_SIZE");
      field_write(preg(p, P_CPL_CONS), 32'hFFFF_ABCD, 4'hF, 32'h2BCD, "CPL_CONS");
      field_write(preg(p, P_CPL_SIZE), 32'hFFFF_FFF5, 4'hF, 32'h5, "CPL_SIZE");
      field_write(preg(p, P_CPL_CONS), 32'hFFFF_FF07, 4'b0001, 32'h7, "CPL_CONS");
      field_write(preg(p, P_CPL_CONS), 32'hFFFF_FFFF, 4'b1110, 32'h7, "CPL_CONS");

      // Enabled on an empty ring, so nothing is fetched
      field_write(preg(p, P_CMD_PROD), 32'hFFFF_0000, 4'hF, 32'h0, "CMD_PROD");
      field_write(preg(p, P_CTRL), 32'h0000_0001, 4'b1110, 32'h0, "CTRL");
      field_write(preg(p, P_CTRL), 32'hFFFF_FFFD, 4'hF, 32'h1, "CTRL");
      field_write(preg(p, P_CTRL), 32'hFFFF_FFFC, 4'hF, 32'h0, "CTRL");
    end
    reg_write(REG_IRQ_ENABLE, 32'h0);
    reg_write(REG_MAX_WEIGHT, 32'h1);
    reg_write(REG_SCRUB_PERIOD, 32'd16);
    reg_write(REG_WALK_CHUNK, WALK_CHUNK_RESET);
    reg_write(REG_ACCOUNT_SELECT, 32'h0);

    // Rings of four entries, every ring word, doorbell and CPL_CONS
    // written with ones outside the fields
    index_upper = 32'hFFFF_0000;
    for (int p = 0; p < PARTS; p++) field_ring(p, 2, 2, 1);
    start_pollers();
    for (int p = 1; p < PARTS; p++) field_map(vrfs[p], p);
    gen.traffic_vrfs = vrfs;
    traffic_on = 1'b1;
    for (int p = 0; p < PARTS; p++) begin
      for (int k = 0; k < 8; k++) begin
        ins(p, vrfs[p], FAM_V4, ip4(10, p, k, 0), 24, 20'(16 * p + k + 1), k % 3 == 2 || k == 7);
      end
      for (int k = 0; k < 4; k++) del(p, vrfs[p], FAM_V4, ip4(10, p, 2 * k, 0), 24, k == 3);
    end
    wait_commands();
    traffic_on = 1'b0;
    expect_status_count(ST_SUCCESS, 12 * PARTS);
    sweep(vrfs, 4);

    // ACCT_SELECT picks its entry by its fields alone
    acct_write(1, LEAF4, REG_ACCOUNT_CAP, 100, 1'b0);
    field_write(REG_ACCOUNT_SELECT, 32'hFFFF_EFF1, 4'hF, 32'h0F01, "ACCT_SELECT");
    reg_expect(REG_ACCOUNT_CAP, 100, '1, "ACCT_CAP of partition 1, class 15");
    acct_field_write(REG_ACCOUNT_CAP, 32'hFFFE_0065, 4'hF, 1'b0, 101, "cap");
    acct_select(1, LEAF4);
    reg_expect(REG_ACCOUNT_CAP, 101, '1, "ACCT_CAP of partition 1, class 15");
    field_write(REG_ACCOUNT_SELECT, 32'hFFFF_EEFF, 4'b0010, 32'h0E01, "ACCT_SELECT");
    reg_expect(REG_ACCOUNT_CAP, depth(CFG, FAM_V4, CFG.stages - 2), '1,
               "ACCT_CAP of partition 1, class 14");
    acct_write(1, LEAF4, REG_ACCOUNT_CAP, leaf_depth, 1'b0);
    acct_select(3, FIELD_OVF_CLASS);
    acct_field_write(REG_ACCOUNT_RESERVATION, 32'hFFFE_0004, 4'hF, 1'b0, 4, "reservation");
    acct_field_write(REG_ACCOUNT_CAP, 32'hFFFE_0020, 4'hF, 1'b0, 32, "cap");
    acct_field_write(REG_ACCOUNT_RESERVATION, 32'hFFFE_0000, 4'hF, 1'b0, 0, "reservation");
    acct_field_write(REG_ACCOUNT_CAP, 32'hFFFE_0000 | CFG.ovf_entries, 4'hF, 1'b0,
                     CFG.ovf_entries, "cap");

    // Steps of equal cost share the engine as the weights 1 and 3
    field_map(50, 1);
    field_map(51, 2);
    field_ring(1, 5, 5, 1);
    field_ring(2, 5, 5, 3);
    field_write(REG_MAX_WEIGHT, 32'hFFFF_FF03, 4'hF, 32'h3, "MAX_WEIGHT");
    flood_on = 1'b1;
    fork
      flood(1, 50);
      flood(2, 51);
    join_none
    start = cyc;
    while (stored_count[1] < 8 || stored_count[2] < 8) begin
      @(posedge clk);
      if (cyc - start > 200000) finish_fail("the floods of partitions 1 and 2 did not start");
    end
    base = stored_count;
    while (stored_count[1] + stored_count[2] < base[1] + base[2] + FIELD_WINDOW) begin
      @(posedge clk);
      if (cyc - start > 400000) finish_fail("the floods of partitions 1 and 2 stalled");
    end
    done[1] = stored_count[1] - base[1];
    done[2] = stored_count[2] - base[2];
    flood_on = 1'b0;
    wait_commands(400000);
    ratio = (done[1] == 0) ? 0.0 : real'(done[2]) / real'(done[1]);
    $display("MEASURE weights 3 and 1 at MAX_WEIGHT 3: %0d and %0d steps, ratio %.2f", done[2],
             done[1], ratio);
    if (ratio < FIELD_RATIO_LOW || ratio > FIELD_RATIO_HIGH) begin
      fail($sformatf("weights 3 and 1: %0d and %0d steps, ratio %.2f", done[2], done[1], ratio));
    end else begin
      pass();
    end

    // RESTART acts only with byte 0 strobed
    u_mem.arm_read_error(cmd_base[3], cmd_base[3] + 64'(32 * cmd_size[3]), 1);
    for (int k = 0; k < 6; k++) begin
      ins(3, vrfs[3], FAM_V4, ip4(10, 3, 100 + k, 0), 24, 20'(k), k % 2 == 1);
    end
    start = cyc;
    do begin
      reg_read(REG_RING_STOPPED, data);
      kick();
      if (cyc - start > 50000) finish_fail("RING_STOPPED bit 3 never set");
    end while (!data[3]);
    field_write(preg(3, P_CTRL), 32'h0000_0003, 4'b1110, 32'h1, "CTRL");
    repeat (500) @(posedge clk);
    reg_expect(REG_RING_STOPPED, 32'h8, '1, "RING_STOPPED after CTRL without byte 0");
    field_write(preg(3, P_CTRL), 32'hFFFF_FFFF, 4'hF, 32'h1, "CTRL");
    wait_commands();
    reg_expect(REG_RING_STOPPED, 32'h0, '1, "RING_STOPPED after RESTART");

    // Interrupt enable and status with ones outside the fields
    reg_expect(REG_IRQ_STATUS, 32'h3, '1, "IRQ_STATUS with completions and a ring error");
    field_write(REG_IRQ_ENABLE, 32'hFFFF_FF80, 4'hF, 32'h0, "IRQ_ENABLE");
    expect_irq_line(1'b0, "no cause enabled");
    field_write(REG_IRQ_ENABLE, 32'hFFFF_FF82, 4'hF, 32'h2, "IRQ_ENABLE");
    expect_irq_line(1'b1, "RING_ERROR enabled and set");
    field_write(REG_IRQ_STATUS, 32'hFFFF_FFFD, 4'hF, 32'h2, "IRQ_STATUS");
    field_write(REG_IRQ_STATUS, 32'h0000_0002, 4'b1110, 32'h2, "IRQ_STATUS");
    expect_irq_line(1'b1, "RING_ERROR written without byte 0");
    field_write(REG_IRQ_STATUS, 32'hFFFF_FF82, 4'b0001, 32'h0, "IRQ_STATUS");
    expect_irq_line(1'b0, "RING_ERROR cleared");
    reg_write(REG_IRQ_ENABLE, 32'h0);

    // Lookup counts of the VRF in CTR_VRF's field, snapshots only on the
    // bits of CTR_CTRL's field
    sweep('{vrfs[1]}, 8);
    counter_snapshot(vrfs[1], 1'b0, seen, 1'b1, 1'b0, 1'b1);
    if (seen.hit + seen.miss == 0) fail("no lookups counted before the snapshot");
    sweep('{vrfs[1]}, 8);
    field_write(REG_CTR_CTRL, 32'hFFFF_FFFC, 4'hF, 32'h0, "CTR_CTRL");
    field_write(REG_CTR_CTRL, 32'h0000_0003, 4'b1110, 32'h0, "CTR_CTRL");
    snapshot_registers(again);
    if (again != seen) begin
      fail($sformatf("snapshot registers %s after CTR_CTRL writes without SNAPSHOT, %s before",
                     counts_str(again), counts_str(seen)));
    end else begin
      pass();
    end
    counter_snapshot(vrfs[1], 1'b1, seen, 1'b1, 1'b0, 1'b1);
    sweep('{vrfs[1]}, 2);
    counter_snapshot(vrfs[1], 1'b0, seen, 1'b1, 1'b0, 1'b1);
    field_leftover();
  endtask

  // ERROR, FAULT AND SCRUBBER REGISTERS
  task automatic field_count_clear(int unsigned addr, string name);
    logic [31:0] count;
    reg_read(addr, count);
    if (count == 0) begin
      fail($sformatf("%s is 0, so its clear shows nothing", name));
      return;
    end
    field_write(addr, 32'hFFFF_FFFF, 4'b1110, count, name);
    field_write(addr, 32'hFFFF_FF00, 4'hF, 32'h0, name);
  endtask

  task automatic test_reg_fields_ecc();
    bit planted;
    logic [31:0] data;
    scrub_counts_t previous;
    scrub_counts_t after;
    scrub_counts_t step = '{corrected: 1, uncorrectable: 0, lost: 0, dropped: 0};
    int unsigned ptr;
    start_test();
    ecc_setup();

    // Counts clear on any write with byte 0 strobed
    plant_error(TARGET_ROOT, 0, FAM_V4, 190, 1, planted);
    sweep('{190}, 4);
    field_count_clear(REG_ECC_CORRECTED, "ECC_CORRECTED");
    plant_error(TARGET_ROOT, 0, FAM_V4, 191, 2, planted);
    error_expected[0][model.table_id(191, FAM_V4)] = ERR_ONLY;
    sweep('{191}, 4);
    field_count_clear(REG_ECC_UNCORRECTABLE, "ECC_UNCORRECTABLE");

    // The log clears on VALID alone, with byte 0 strobed
    reg_read(REG_ECC_LOG_STATUS, data);
    if (!data[0] || (data & ~32'h0000_1F13) != 0) begin
      fail($sformatf("ECC_LOG_STATUS 0x%08h after an uncorrectable root entry", data));
    end
    field_write(REG_ECC_LOG_STATUS, 32'hFFFF_FFFE, 4'hF, data, "ECC_LOG_STATUS");
    field_write(REG_ECC_LOG_STATUS, 32'h0000_0001, 4'b1110, data, "ECC_LOG_STATUS");
    reg_write(REG_ECC_LOG_STATUS, 32'hFFFF_FFFF);
    reg_expect(REG_ECC_LOG_STATUS, 32'h0, 32'h1, "ECC_LOG_STATUS.VALID after a write of ones");

    // A faulted VRF seen through FAULT_VRF's field
    inject_arm(TARGET_ROOT, BOTH_LANES, 0, 0, 1'b0, int'(FAM_V4) * VRFS + 192, 2);
    insert_route(0, first_route(192, FAM_V4));
    wait_commands();
    inject.armed = 1'b0;
    error_expected[0][model.table_id(192, FAM_V4)] = ERR_ONLY;
    error_expected[1][model.table_id(192, FAM_V4)] = ERR_ONLY;
    submit_refused(0, OP_INSERT, FAM_V4, 192, ip4(10, 192, 99, 0), 24);
    wait_commands();
    field_write(REG_FAULT_VRF, 32'hFFFF_F000 | 192, 4'hF, 192, "FAULT_VRF");
    reg_expect(REG_FAULT_STATUS, 32'h0001_0001, '1, "FAULT_STATUS of faulted vrf 192");
    field_write(REG_FAULT_VRF, 32'hFFFF_F000 | 193, 4'hF, 193, "FAULT_VRF");
    reg_expect(REG_FAULT_STATUS, 32'h0001_0000, '1, "FAULT_STATUS of vrf 193");
    field_write(REG_FAULT_VRF, 32'hFFFF_FF00 | 192, 4'b0001, 192, "FAULT_VRF");
    field_write(REG_FAULT_STATUS, 32'hFFFF_FFFE, 4'hF, 32'h0001_0001, "FAULT_STATUS");
    field_write(REG_FAULT_STATUS, 32'h0000_0001, 4'b1110, 32'h0001_0001, "FAULT_STATUS");
    field_write(REG_FAULT_STATUS, 32'hFFFF_FFFF, 4'hF, 32'h0, "FAULT_STATUS");
    reg_expect(REG_FAULT_LAST, 32'h8000_00C0, '1, "FAULT_LAST");
    insert_route(0, first_route(192, FAM_V6));
    wait_commands();

    // The scrubber starts on ENABLE alone and its counts clear on CLEAR
    scrub_plant(194, 0, 1, ptr);
    scrub_counts(previous);
    field_write(REG_SCRUB_CTRL, 32'h0000_0001, 4'b1110, 32'h0, "SCRUB_CTRL");
    field_write(REG_SCRUB_PERIOD, 32'hFFFF_FF01, 4'hF, 32'h2, "SCRUB_PERIOD");
    field_write(REG_SCRUB_CTRL, 32'hFFFF_FFFD, 4'hF, 32'h1, "SCRUB_CTRL");
    scrub_wait(previous, after);
    if (after != previous + step) begin
      fail($sformatf("scrub of one flip: corrected %0d uncorrectable %0d lost %0d dropped %0d",
                     after.corrected, after.uncorrectable, after.lost, after.dropped));
    end else begin
      pass();
    end
    field_write(REG_SCRUB_CTRL, 32'hFFFF_FFFE, 4'hF, 32'h0, "SCRUB_CTRL");
    scrub_counts(after);
    if (after != '0) begin
      fail($sformatf("after CLEAR: corrected %0d uncorrectable %0d lost %0d dropped %0d",
                     after.corrected, after.uncorrectable, after.lost, after.dropped));
    end else begin
      pass();
    end
    sweep('{194}, 4);
    errors_clear();
    field_leftover();
  endtask

  // DISPATCH
  initial
    forever begin
      wait (test_go == FIELD_TEST_BASE + 1);
      test_acct_field_bits();
      test_go = 0;
    end

  initial
    forever begin
      wait (test_go == FIELD_TEST_BASE + 2);
      test_reg_fields();
      test_go = 0;
    end

  initial
    forever begin
      wait (test_go == FIELD_TEST_BASE + 3);
      test_reg_fields_ecc();
      test_go = 0;
    end
