// Unit testbench of the maintenance sequencer: init, overlapping waves and the scrubber port.
module tb;
  import hem_pkg::*;

`ifdef TB_CFG_PROOF
  localparam hem_cfg_t CFG = HEM_CFG_PROOF;
`elsif TB_CFG_FULL
  localparam hem_cfg_t CFG = HEM_CFG_FULL;
`else
  localparam hem_cfg_t CFG = HEM_CFG_REDUCED;
`endif
  localparam int SLOT_W = $clog2(CFG.frame_len);
  localparam int DONE = off_stage(CFG.stages);
  localparam int WAVES = 160;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // FRAME
  logic [SLOT_W-1:0] slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot <= '0;
    end else begin
      slot <= (slot == SLOT_W'(CFG.frame_len - 1)) ? '0 : slot + 1'b1;
    end
  end

  // DUT
  logic                                   init_done;
  logic                                   wave_valid = 1'b0;
  logic                                   wave_ready;
  hem_wave_t                              wave = '0;
  logic             [    WAVE_ID_W-1:0]   wave_id;
  logic                                   wave_done;
  logic             [    WAVE_ID_W-1:0]   wave_done_id;
  logic                                   scrub_valid = 1'b0;
  logic                                   scrub_ready;
  hem_wave_t                              scrub_wave = '0;
  logic             [              7:0]   scrub_period = 8'd16;
  logic                                   scrub_done;
  hem_probe_t       [1:0]                 probe;
  hem_mnt_root_t                          mnt_root;
  hem_mnt_default_t                       mnt_default;
  hem_mnt_node_t    [1:0][MAX_STAGES-1:0] mnt_node;
  hem_mnt_ovf_t                           mnt_ovf;
  hem_ovf_probe_t                         ovf_probe;

  hem_maint_seq #(
      .CFG(CFG)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .slot_i       (slot),
      .init_done_o  (init_done),
      .wave_valid_i (wave_valid),
      .wave_ready_o (wave_ready),
      .wave_i       (wave),
      .wave_id_o     (wave_id),
      .wave_done_o   (wave_done),
      .wave_done_id_o(wave_done_id),
      .scrub_valid_i (scrub_valid),
      .scrub_ready_o (scrub_ready),
      .scrub_wave_i  (scrub_wave),
      .scrub_period_i(scrub_period),
      .scrub_done_o  (scrub_done),
      .probe_o      (probe),
      .mnt_root_o   (mnt_root),
      .mnt_default_o(mnt_default),
      .mnt_node_o   (mnt_node),
      .mnt_ovf_o    (mnt_ovf),
      .ovf_probe_o  (ovf_probe)
  );

  // CHECK COUNTS
  int passed = 0;
  int failed = 0;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL at %0t: %s", $time, what);
    end
  endfunction

  // MEMORY MAP
  // Memories are numbered 0..15 for {family, stage}, 16 root, 17 default, 18 overflow.
  localparam int MEM_ROOT = 2 * MAX_STAGES;
  localparam int MEM_DEFAULT = MEM_ROOT + 1;
  localparam int MEM_OVF = MEM_ROOT + 2;
  localparam int MEMS = MEM_ROOT + 3;

  function automatic bit exists(int mem);
    if (mem < MEM_ROOT) begin
      return has_memory(CFG, mem / MAX_STAGES != 0, mem % MAX_STAGES);
    end
    return 1'b1;
  endfunction

  function automatic int words(int mem);
    if (mem < MEM_ROOT) begin
      return exists(mem) ? int'(depth(CFG, mem / MAX_STAGES != 0, mem % MAX_STAGES)) : 0;
    end
    if (mem == MEM_OVF) begin
      return CFG.ovf_entries;
    end
    return 2 * CFG.vrfs;
  endfunction

  function automatic int slot_of(int mem);
    if (mem < MEM_ROOT) begin
      return off_stage(mem % MAX_STAGES);
    end
    case (mem)
      MEM_ROOT: return OFF_ROOT;
      MEM_DEFAULT: return off_default(CFG);
      default: return OFF_OVF;
    endcase
  endfunction

  // INIT COVERAGE
  bit init_seen[MEMS][];
  int init_cycles;

  task automatic init_clear();
    for (int mem = 0; mem < MEMS; mem++) begin
      init_seen[mem] = new[words(mem)];
    end
    init_cycles = 0;
  endtask

  function automatic void init_mark(int mem, int address, bit zero_data);
    check(exists(mem) && mem != MEM_OVF, $sformatf("init write to missing memory %0d", mem));
    check(zero_data, $sformatf("init word of memory %0d address %0d not zero", mem, address));
    if (address >= words(mem)) begin
      check(1'b0, $sformatf("init address %0d beyond memory %0d", address, mem));
    end else begin
      check(!init_seen[mem][address], $sformatf(
            "init wrote memory %0d address %0d twice", mem, address));
      init_seen[mem][address] = 1'b1;
    end
  endfunction

  task automatic init_sample();
    init_cycles++;
    for (int family = 0; family < 2; family++) begin
      for (int stage = 0; stage < MAX_STAGES; stage++) begin
        if (mnt_node[family][stage].op != MNT_NONE) begin
          check(mnt_node[family][stage].op == MNT_WRITE, "init node operation not a write");
          init_mark(family * MAX_STAGES + stage, int'(mnt_node[family][stage].addr),
                    mnt_node[family][stage].node == '0);
        end
      end
    end
    if (mnt_root.op != MNT_NONE) begin
      check(mnt_root.op == MNT_WRITE, "init root operation not a write");
      init_mark(MEM_ROOT, int'(mnt_root.vrf) + (mnt_root.family ? CFG.vrfs : 0),
                mnt_root.root == '0);
    end
    if (mnt_default.op != MNT_NONE) begin
      check(mnt_default.op == MNT_WRITE, "init default operation not a write");
      init_mark(MEM_DEFAULT, int'(mnt_default.vrf) + (mnt_default.family ? CFG.vrfs : 0),
                mnt_default.dflt == '0);
    end
    check(!mnt_ovf.write, "overflow write during init");
    check(!ovf_probe.valid && !probe[0].valid && !probe[1].valid, "probe during init");
    check(!wave_ready && !wave_done && !scrub_ready && !scrub_done, "wave handshake during init");
  endtask

  task automatic init_verify();
    int missing;
    for (int mem = 0; mem < MEMS; mem++) begin
      if (mem != MEM_OVF) begin
        missing = 0;
        for (int address = 0; address < words(mem); address++) begin
          missing += int'(!init_seen[mem][address]);
        end
        check(missing == 0, $sformatf("init left %0d words of memory %0d", missing, mem));
      end
    end
    $display("init took %0d cycles", init_cycles);
  endtask

  // WAVE GENERATION
  function automatic hem_node_t random_node();
    hem_node_t node;
    logic [NODE_W-1:0] bits;
    for (int b = 0; b < NODE_W; b += 32) begin
      bits[b+:32] = $urandom;
    end
    node = bits;
    return node;
  endfunction

  function automatic hem_wave_op_t random_op(int mem);
    hem_wave_op_t op;
    op = '0;
    op.valid = 1'b1;
    op.op = MNT_WRITE;
    op.node = random_node();
    op.root = hem_root_t'($bits(hem_root_t)'($urandom));
    op.dflt = hem_default_t'($bits(hem_default_t)'($urandom));
    op.ovf = hem_ovf_entry_t
        '($bits(hem_ovf_entry_t)'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom}));
    op.family = 1'($urandom_range(1));
    op.addr = PTR_W'($urandom_range(words(mem) - 1));
    if (mem < MEM_ROOT) begin
      op.target = TGT_NODE;
      op.family = mem / MAX_STAGES != 0;
      op.stage = STAGE_W'(mem % MAX_STAGES);
      op.op = ($urandom_range(1) == 0) ? MNT_READ : MNT_WRITE;
    end else if (mem == MEM_ROOT) begin
      op.target = TGT_ROOT;
      op.addr   = PTR_W'($urandom_range(CFG.vrfs - 1));
      op.op     = ($urandom_range(1) == 0) ? MNT_READ : MNT_WRITE;
    end else if (mem == MEM_DEFAULT) begin
      op.target = TGT_DEFAULT;
      op.addr   = PTR_W'($urandom_range(CFG.vrfs - 1));
      op.op     = ($urandom_range(1) == 0) ? MNT_READ : MNT_WRITE;
    end else begin
      op.target = TGT_OVF;
    end
    return op;
  endfunction

  function automatic hem_wave_t random_wave();
    hem_wave_t w;
    int mems[$];
    int pick;
    w = '0;
    for (int mem = 0; mem < MEMS; mem++) begin
      if (exists(mem)) begin
        mems.push_back(mem);
      end
    end
    for (int i = 0; i < WAVE_WRITES; i++) begin
      pick = int'($urandom_range(mems.size() - 1));
      w.ops[i] = random_op(mems[pick]);
      mems.delete(pick);
      // An invalid operation carries junk that must be ignored.
      if ($urandom_range(3) == 0) begin
        w.ops[i].valid = 1'b0;
      end
    end
    for (int lane = 0; lane < 2; lane++) begin
      w.probe[lane] =
          hem_probe_t'($bits(hem_probe_t)'({$urandom, $urandom, $urandom, $urandom, $urandom}));
      w.probe[lane].valid = 1'($urandom_range(1));
    end
    w.ovf_probe = hem_ovf_probe_t
        '($bits(hem_ovf_probe_t)'({$urandom, $urandom, $urandom, $urandom, $urandom}));
    w.ovf_probe.valid = 1'($urandom_range(1));
    return w;
  endfunction

  // REFERENCE COUNTERS
  // Every slot-0 bubble takes the next wave id from reset on. Frames for the
  // scrubber's guarantee are counted from init done.
  logic [WAVE_ID_W-1:0] model_id;
  int                   model_frame;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_id    <= '0;
      model_frame <= 0;
    end else if (slot == '0) begin
      model_id <= model_id + 1'b1;
      if (init_done) begin
        model_frame <= (model_frame + 1 >= int'(scrub_period)) ? 0 : model_frame + 1;
      end
    end
  end

  // WAVE CHECKS
  typedef struct {
    int        start;
    hem_wave_t w;
    logic [WAVE_ID_W-1:0] id;
    bit        scrub;
  } flight_t;

  int        cycle = 0;
  flight_t   flights[$];
  int        waves_done = 0;
  int        scrub_done_count = 0;
  int        ops_seen = 0;
  int        reads_seen = 0;
  int        late_offers = 0;  // offers made outside slot 0
  int        max_flights = 0;
  int        accepted = 0;
  int        scrub_accepted = 0;
  int        scrub_won = 0;  // scrubber taken while the engine offered

  function automatic int op_mem(hem_wave_op_t op);
    case (op.target)
      TGT_ROOT: return MEM_ROOT;
      TGT_DEFAULT: return MEM_DEFAULT;
      TGT_OVF: return MEM_OVF;
      default: return int'(op.family) * MAX_STAGES + int'(op.stage);
    endcase
  endfunction

  // The operation due on memory mem in this cycle, if any, from any wave in
  // flight. Two due operations on one memory fail the check.
  function automatic bit due_op(int mem, output hem_wave_op_t op);
    int found;
    found = 0;
    foreach (flights[f]) begin
      for (int i = 0; i < WAVE_WRITES; i++) begin
        if (flights[f].w.ops[i].valid && op_mem(flights[f].w.ops[i]) == mem
            && cycle == flights[f].start + slot_of(mem)) begin
          op = flights[f].w.ops[i];
          found++;
        end
      end
    end
    check(found <= 1, $sformatf("%0d operations due on memory %0d", found, mem));
    if (found != 0) begin
      ops_seen++;
      reads_seen += int'(op.op == MNT_READ);
    end
    return found != 0;
  endfunction

  task automatic ports_sample();
    hem_wave_op_t op;
    bit expect_done;
    logic [WAVE_ID_W-1:0] expect_id;
    bit expect_scrub;

    for (int family = 0; family < 2; family++) begin
      for (int stage = 0; stage < MAX_STAGES; stage++) begin
        if (!due_op(family * MAX_STAGES + stage, op)) begin
          check(mnt_node[family][stage].op == MNT_NONE, $sformatf(
                "node port %0d/%0d busy outside its slot", family, stage));
        end else begin
          check(mnt_node[family][stage].op == op.op && mnt_node[family][stage].addr == op.addr,
                $sformatf(
                "node port %0d/%0d op %0d addr %0d, expected %0d %0d",
                family,
                stage,
                mnt_node[family][stage].op,
                mnt_node[family][stage].addr,
                op.op,
                op.addr
                ));
          if (op.op == MNT_WRITE) begin
            check(mnt_node[family][stage].node == op.node, $sformatf(
                  "node port %0d/%0d write data", family, stage));
          end
        end
      end
    end

    if (!due_op(MEM_ROOT, op)) begin
      check(mnt_root.op == MNT_NONE, "root port busy outside its slot");
    end else if (op.op == MNT_READ) begin
      check(mnt_root.op == MNT_READ && mnt_root.family == op.family
            && mnt_root.vrf == VRF_W'(op.addr), "root port read");
    end else begin
      check(mnt_root == '{op: op.op, family: op.family, vrf: VRF_W'(op.addr), root: op.root},
            "root port write");
    end

    if (!due_op(MEM_DEFAULT, op)) begin
      check(mnt_default.op == MNT_NONE, "default port busy outside its slot");
    end else if (op.op == MNT_READ) begin
      check(mnt_default.op == MNT_READ && mnt_default.family == op.family
            && mnt_default.vrf == VRF_W'(op.addr), "default port read");
    end else begin
      check(mnt_default == '{op: op.op, family: op.family, vrf: VRF_W'(op.addr), dflt: op.dflt},
            "default port write");
    end

    if (!due_op(MEM_OVF, op)) begin
      check(!mnt_ovf.write, "overflow port busy outside its slot");
    end else begin
      check(mnt_ovf == '{write: 1'b1, index: OVF_IDX_W'(op.addr), entry: op.ovf},
            "overflow port operation");
    end

    begin
      bit probe_due;
      hem_ovf_probe_t expect_ovf;
      probe_due = 1'b0;
      foreach (flights[f]) begin
        if (!flights[f].scrub && cycle == flights[f].start + OFF_OVF
            && flights[f].w.ovf_probe.valid) begin
          probe_due  = 1'b1;
          expect_ovf = flights[f].w.ovf_probe;
          expect_ovf.wave = flights[f].id;
        end
      end
      if (probe_due) begin
        check(ovf_probe == expect_ovf, "overflow probe");
      end else begin
        check(!ovf_probe.valid, "overflow probe outside its slot");
      end
    end

    expect_done = 1'b0;
    expect_id = '0;
    expect_scrub = 1'b0;
    foreach (flights[f]) begin
      if (cycle == flights[f].start + DONE) begin
        expect_done  = 1'b1;
        expect_id    = flights[f].id;
        expect_scrub = flights[f].scrub;
      end
    end
    check(wave_done == expect_done && scrub_done == (expect_done && expect_scrub), $sformatf(
          "wave done %0b scrub done %0b, expected %0b %0b", wave_done, scrub_done, expect_done,
          expect_done && expect_scrub));
    if (expect_done) begin
      check(wave_done_id == expect_id, $sformatf(
            "wave done id %0d, expected %0d", wave_done_id, expect_id));
    end
    waves_done += int'(wave_done);
    scrub_done_count += int'(scrub_done);
  endtask

  // Readies follow the arbitration rules and never a later offer.
  task automatic handshake_sample();
    bit take;
    bit guaranteed;
    take = init_done && slot == '0;
    guaranteed = scrub_period != '0 && model_frame == 0;
    check(wave_ready == (take && !(guaranteed && scrub_valid)), $sformatf(
          "wave ready %0b (slot %0d, frame %0d, scrub offer %0b)", wave_ready, slot, model_frame,
          scrub_valid));
    check(scrub_ready == (take && (guaranteed || !wave_valid)), $sformatf(
          "scrub ready %0b (slot %0d, frame %0d, engine offer %0b)", scrub_ready, slot,
          model_frame, wave_valid));
    if (slot == '0) begin
      check(wave_id == model_id, $sformatf("wave id %0d, expected %0d", wave_id, model_id));
    end
    for (int lane = 0; lane < 2; lane++) begin
      if (wave_valid && wave_ready) begin
        hem_probe_t expect_probe;
        expect_probe = wave.probe[lane];
        expect_probe.wave = model_id;
        check(probe[lane] == expect_probe, $sformatf("lane %0d probe at accept", lane));
      end else begin
        check(!probe[lane].valid, $sformatf("lane %0d probe outside an engine wave", lane));
      end
    end
  endtask

  // SEQUENCE
  int seed;

  task automatic tick();
    @(posedge clk);
    #1;
    cycle++;
  endtask

  task automatic wait_init();
    init_clear();
    while (!init_done) begin
      init_sample();
      tick();
    end
    init_verify();
  endtask

  // One cycle of the wave side: sample, note the accepts, advance.
  task automatic wave_cycle();
    bit took_wave;
    bit took_scrub;
    #1;
    ports_sample();
    handshake_sample();
    took_wave  = wave_valid && wave_ready;
    took_scrub = scrub_valid && scrub_ready;
    if (took_wave) begin
      flights.push_back('{start: cycle, w: wave, id: model_id, scrub: 1'b0});
      accepted++;
    end
    if (took_scrub) begin
      flights.push_back('{start: cycle, w: scrub_wave, id: model_id, scrub: 1'b1});
      scrub_accepted++;
      scrub_won += int'(wave_valid);
    end
    tick();
    for (int f = flights.size() - 1; f >= 0; f--) begin
      if (cycle > flights[f].start + DONE) begin
        flights.delete(f);
      end
    end
    if (flights.size() > max_flights) begin
      max_flights = flights.size();
    end
    if (took_wave) begin
      wave_valid = 1'b0;
    end
    if (took_scrub) begin
      scrub_valid = 1'b0;
    end
  endtask

  // Offer engine and scrubber waves. A gap of zero offers the next wave right
  // after an accept, which keeps every frame busy.
  task automatic run_waves(int count, int engine_gap, int scrub_gap);
    for (int offered = 0; offered < count;) begin
      if (!wave_valid && (engine_gap == 0
          || $urandom_range(int'($urandom_range(engine_gap * CFG.frame_len))) == 0)) begin
        wave = random_wave();
        wave_valid = 1'b1;
        offered++;
        late_offers += int'(slot != '0);
      end
      if (!scrub_valid && scrub_gap >= 0 && (scrub_gap == 0
          || $urandom_range(int'($urandom_range(scrub_gap * CFG.frame_len))) == 0)) begin
        scrub_wave = random_wave();
        scrub_valid = 1'b1;
      end
      wave_cycle();
    end
    scrub_gap = -1;
    while (wave_valid || scrub_valid || flights.size() != 0) begin
      wave_cycle();
    end
  endtask

  initial begin
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    init_clear();
    repeat (3) @(posedge clk);
    #1;
    // An offer in the first cycle after reset must wait for init.
    wave = random_wave();
    wave_valid = 1'b1;
    scrub_wave = random_wave();
    scrub_valid = 1'b1;
    rst_n = 1'b1;
    wait_init();
    check(wave_valid && scrub_valid, "offer lost during init");

    // Random gaps, then both sources flat out at several scrubber periods.
    run_waves(WAVES, 3, 20);
    run_waves(WAVES / 4, 0, 0);
    scrub_period = 8'd1;
    run_waves(WAVES / 4, 0, 0);
    scrub_period = 8'd3;
    run_waves(WAVES / 4, 0, 0);
    scrub_period = 8'd0;
    run_waves(WAVES / 4, 0, 0);
    run_waves(WAVES / 4, 2, 0);
    scrub_period = 8'd16;

    // Reset with three waves in flight restarts init.
    wave = random_wave();
    wave_valid = 1'b1;
    for (int taken = 0; taken < 3;) begin
      if (wave_valid && wave_ready) begin
        taken++;
        tick();
        wave = random_wave();
      end else begin
        tick();
      end
    end
    wave_valid = 1'b0;
    repeat (5) tick();
    check(max_flights >= 3 || CFG.stages < 3, $sformatf("at most %0d waves in flight", max_flights));
    rst_n = 1'b0;
    flights.delete();
    repeat (2) tick();
    // An offer in the first cycle after this reset must wait for init too.
    wave = random_wave();
    wave_valid = 1'b1;
    rst_n = 1'b1;
    #1;
    check(!init_done && !wave_ready && !scrub_ready, "init done or ready right after reset");
    wait_init();
    run_waves(WAVES / 4, 1, 5);

    check(waves_done == accepted + scrub_accepted, $sformatf(
          "%0d waves done of %0d accepted", waves_done, accepted + scrub_accepted));
    check(scrub_done_count == scrub_accepted, $sformatf(
          "%0d scrubber waves done of %0d accepted", scrub_done_count, scrub_accepted));
    check(scrub_won > WAVES / 50, $sformatf("scrubber won its frame %0d times", scrub_won));
    check(late_offers > WAVES / 8, $sformatf("only %0d offers outside slot 0", late_offers));
    check(reads_seen > 0, "no maintenance read seen");
    $display("waves %0d (scrubber %0d, %0d won against the engine), operations %0d",
             waves_done, scrub_accepted, scrub_won, ops_seen);
    $display("most waves in flight %0d, late offers %0d", max_flights, late_offers);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_maint_seq failed");
    end
    $finish;
  end

endmodule
