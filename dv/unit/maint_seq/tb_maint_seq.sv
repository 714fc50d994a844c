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
  localparam int WATCHDOG = 200000;  // cycles, about four times a full run

  logic clk = 1'b0;
  logic rst_n = 1'b1;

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
  logic                                   wave_soon = 1'b0;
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
      .wave_soon_i  (wave_soon),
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
  // The message of a check is formatted only when it fails, because most
  // checks run every cycle.
  int passed = 0;
  int failed = 0;

  function automatic void fail(string what);
    failed++;
    if (failed <= 40) $display("FAIL at %0t: %s", $time, what);
  endfunction

`define CHECK(ok, what) \
  begin \
    if (ok) passed++; \
    else fail(what); \
  end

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
    `CHECK(exists(mem) && mem != MEM_OVF, $sformatf("init write to missing memory %0d", mem));
    `CHECK(zero_data, $sformatf("init word of memory %0d address %0d not zero", mem, address));
    if (address >= words(mem)) begin
      `CHECK(1'b0, $sformatf("init address %0d beyond memory %0d", address, mem));
    end else begin
      `CHECK(!init_seen[mem][address], $sformatf(
            "init wrote memory %0d address %0d twice", mem, address));
      init_seen[mem][address] = 1'b1;
    end
  endfunction

  task automatic init_sample();
    init_cycles++;
    for (int family = 0; family < 2; family++) begin
      for (int stage = 0; stage < MAX_STAGES; stage++) begin
        if (mnt_node[family][stage].op != MNT_NONE) begin
          `CHECK(mnt_node[family][stage].op == MNT_WRITE, "init node operation not a write");
          init_mark(family * MAX_STAGES + stage, int'(mnt_node[family][stage].addr),
                    mnt_node[family][stage].node == '0);
        end
      end
    end
    if (mnt_root.op != MNT_NONE) begin
      `CHECK(mnt_root.op == MNT_WRITE, "init root operation not a write");
      init_mark(MEM_ROOT, int'(mnt_root.vrf) + (mnt_root.family ? CFG.vrfs : 0),
                mnt_root.root == '0);
    end
    if (mnt_default.op != MNT_NONE) begin
      `CHECK(mnt_default.op == MNT_WRITE, "init default operation not a write");
      init_mark(MEM_DEFAULT, int'(mnt_default.vrf) + (mnt_default.family ? CFG.vrfs : 0),
                mnt_default.dflt == '0);
    end
    `CHECK(!mnt_ovf.write, "overflow write during init");
    `CHECK(!ovf_probe.valid && !probe[0].valid && !probe[1].valid, "probe during init");
    `CHECK(!wave_ready && !wave_done && !scrub_ready && !scrub_done, "wave handshake during init");
  endtask

  task automatic init_verify();
    int missing;
    for (int mem = 0; mem < MEMS; mem++) begin
      if (mem != MEM_OVF) begin
        missing = 0;
        for (int address = 0; address < words(mem); address++) begin
          missing += int'(!init_seen[mem][address]);
        end
        `CHECK(missing == 0, $sformatf("init left %0d words of memory %0d", missing, mem));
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

  // Half of the scrubber's waves only read, so that both of its
  // arbitration rules are met.
  function automatic hem_wave_t random_scrub_wave();
    hem_wave_t w;
    w = random_wave();
    if ($urandom_range(1) == 0) begin
      for (int i = 0; i < WAVE_WRITES; i++) begin
        if (w.ops[i].target == TGT_OVF) begin
          w.ops[i].valid = 1'b0;
        end
        w.ops[i].op = MNT_READ;
      end
    end
    return w;
  endfunction

  // REFERENCE COUNTERS
  // Every slot-0 bubble takes the next wave id from reset on. Frames for the
  // scrubber's guarantee are counted from init done, and a scrubber wave
  // that writes restarts the count.
  logic [WAVE_ID_W-1:0] model_id;
  int                   model_frame;

  function automatic bit writes(hem_wave_t w);
    for (int i = 0; i < WAVE_WRITES; i++) begin
      if (w.ops[i].valid && w.ops[i].op == MNT_WRITE) return 1'b1;
    end
    return 1'b0;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_id    <= '0;
      model_frame <= 0;
    end else if (slot == '0) begin
      model_id <= model_id + 1'b1;
      if (init_done) begin
        automatic int base = (scrub_valid && scrub_ready && writes(scrub_wave)) ? 0 : model_frame;
        model_frame <= (base + 1 >= int'(scrub_period)) ? 0 : base + 1;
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
  int        soon_raised = 0;  // engine offers first seen in slot 0
  int        max_flights = 0;
  int        accepted = 0;
  int        scrub_accepted = 0;
  int        scrub_won = 0;  // scrubber taken while the engine offered
  int        write_won = 0;  // of those, outside the guaranteed frame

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
    `CHECK(found <= 1, $sformatf("%0d operations due on memory %0d", found, mem));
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
          `CHECK(mnt_node[family][stage].op == MNT_NONE, $sformatf(
                "node port %0d/%0d busy outside its slot", family, stage));
        end else begin
          `CHECK(mnt_node[family][stage].op == op.op && mnt_node[family][stage].addr == op.addr,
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
            `CHECK(mnt_node[family][stage].node == op.node, $sformatf(
                  "node port %0d/%0d write data", family, stage));
          end
        end
      end
    end

    if (!due_op(MEM_ROOT, op)) begin
      `CHECK(mnt_root.op == MNT_NONE, "root port busy outside its slot");
    end else if (op.op == MNT_READ) begin
      `CHECK(mnt_root.op == MNT_READ && mnt_root.family == op.family
            && mnt_root.vrf == VRF_W'(op.addr), "root port read");
    end else begin
      `CHECK(mnt_root == hem_mnt_root_t'{op: op.op, family: op.family, vrf: VRF_W'(op.addr), root: op.root},
            "root port write");
    end

    if (!due_op(MEM_DEFAULT, op)) begin
      `CHECK(mnt_default.op == MNT_NONE, "default port busy outside its slot");
    end else if (op.op == MNT_READ) begin
      `CHECK(mnt_default.op == MNT_READ && mnt_default.family == op.family
            && mnt_default.vrf == VRF_W'(op.addr), "default port read");
    end else begin
      `CHECK(mnt_default == hem_mnt_default_t'{op: op.op, family: op.family, vrf: VRF_W'(op.addr), dflt: op.dflt},
            "default port write");
    end

    if (!due_op(MEM_OVF, op)) begin
      `CHECK(!mnt_ovf.write, "overflow port busy outside its slot");
    end else begin
      `CHECK(mnt_ovf == hem_mnt_ovf_t'{write: 1'b1, index: OVF_IDX_W'(op.addr), entry: op.ovf},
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
        `CHECK(ovf_probe == expect_ovf, "overflow probe");
      end else begin
        `CHECK(!ovf_probe.valid, "overflow probe outside its slot");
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
    `CHECK(wave_done == expect_done && scrub_done == (expect_done && expect_scrub), $sformatf(
          "wave done %0b scrub done %0b, expected %0b %0b", wave_done, scrub_done, expect_done,
          expect_done && expect_scrub));
    if (expect_done) begin
      `CHECK(wave_done_id == expect_id, $sformatf(
            "wave done id %0d, expected %0d", wave_done_id, expect_id));
    end
    waves_done += int'(wave_done);
    scrub_done_count += int'(scrub_done);
  endtask

  // Readies follow the arbitration rules, applied to the offers of the
  // cycle before slot 0, and never a later offer. The scrubber goes first in
  // its guaranteed frame and with a wave that writes, and takes an idle
  // frame when the engine neither offers nor says it will.
  bit scrub_claim_q = 1'b0;

  always @(posedge clk) begin
    scrub_claim_q <= scrub_valid && ((scrub_period != '0 && model_frame == 0) ||
        writes(scrub_wave) || !(wave_valid || wave_soon));
  end

  task automatic handshake_sample();
    bit take;
    take = init_done && slot == '0;
    `CHECK(wave_ready == (take && !scrub_claim_q), $sformatf(
          "wave ready %0b (slot %0d, frame %0d, scrubber claim %0b)", wave_ready, slot,
          model_frame, scrub_claim_q));
    `CHECK(scrub_ready == (take && scrub_claim_q), $sformatf(
          "scrub ready %0b (slot %0d, frame %0d, scrubber claim %0b)", scrub_ready, slot,
          model_frame, scrub_claim_q));
    if (slot == '0) begin
      `CHECK(wave_id == model_id, $sformatf("wave id %0d, expected %0d", wave_id, model_id));
    end
    for (int lane = 0; lane < 2; lane++) begin
      if (wave_valid && wave_ready) begin
        hem_probe_t expect_probe;
        expect_probe = wave.probe[lane];
        expect_probe.wave = model_id;
        `CHECK(probe[lane] == expect_probe, $sformatf("lane %0d probe at accept", lane));
      end else begin
        `CHECK(!probe[lane].valid, $sformatf("lane %0d probe outside an engine wave", lane));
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
      write_won += int'(wave_valid && (scrub_period == '0 || model_frame != 0));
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

  // Offer engine and scrubber waves until count of them have been taken,
  // then let every offer and wave in flight finish. A gap of zero offers the
  // next wave right after an accept, which keeps every frame busy. A
  // scrubber that goes first in every frame holds the engine off, so the
  // count covers both sources.
  // The engine side decides each offer a cycle ahead and shows it on
  // wave_soon, which is wrong one time in ten.
  task automatic run_waves(int count, int engine_gap, int scrub_gap);
    int  start;
    bit  offering;
    bit  offer_next;
    start = accepted + scrub_accepted;
    offering = 1'b1;
    offer_next = 1'b0;
    while (offering || wave_valid || scrub_valid || flights.size() != 0) begin
      if (offer_next && !wave_valid) begin
        wave = random_wave();
        wave_valid = 1'b1;
        late_offers += int'(slot != '0);
        soon_raised += int'(slot == '0);
      end
      offer_next = offering && (engine_gap == 0
          || $urandom_range(int'($urandom_range(engine_gap * CFG.frame_len))) == 0);
      wave_soon = offer_next ^ ($urandom_range(9) == 0);
      if (offering && !scrub_valid && (scrub_gap == 0
          || $urandom_range(int'($urandom_range(scrub_gap * CFG.frame_len))) == 0)) begin
        scrub_wave = random_scrub_wave();
        scrub_valid = 1'b1;
      end
      wave_cycle();
      offering = accepted + scrub_accepted - start < count;
    end
  endtask

  // Three engine waves taken back to back, then a reset while they are in
  // flight.
  task automatic reset_in_flight();
    int  taken;
    bit  take;
    taken = 0;
    while (taken < 3) begin
      if (!wave_valid) begin
        wave = random_wave();
        wave_valid = 1'b1;
      end
      take = wave_valid && wave_ready;
      tick();
      if (take) begin
        taken++;
        wave_valid = 1'b0;
      end
    end
    repeat (5) tick();
    rst_n = 1'b0;
    flights.delete();
    repeat (2) tick();
  endtask

  // WATCHDOG
  initial begin
    repeat (WATCHDOG) @(posedge clk);
    fail($sformatf("watchdog: no verdict after %0d cycles", WATCHDOG));
    $display("%0d passed, %0d failed", passed, failed);
    $fatal(1, "tb_maint_seq watchdog");
  end

  // PHASES
  // Each phase is one call of run_waves, so that the simulator that compiles
  // to C++ builds the wave checks once.
  typedef struct {
    string name;
    int    count;
    int    engine_gap;
    int    scrub_gap;
    int    period;
    bit    reset;  // reset and init before the phase
  } phase_t;

  localparam int PHASES = 8;

  phase_t phases[PHASES];

  initial begin
    phases = '{
        '{"random gaps", WAVES, 3, 20, 16, 1'b1},
        '{"flat out, scrubber period 16", WAVES / 4, 0, 0, 16, 1'b0},
        '{"flat out, scrubber period 1", WAVES / 4, 0, 0, 1, 1'b0},
        '{"flat out, scrubber period 3", WAVES / 4, 0, 0, 3, 1'b0},
        '{"flat out, no scrubber frame", WAVES / 4, 0, 0, 0, 1'b0},
        '{"engine gaps, no scrubber frame", WAVES / 4, 2, 0, 0, 1'b0},
        '{"scrubber gaps, no scrubber frame", WAVES / 4, 0, 2, 0, 1'b0},
        '{"after a reset with waves in flight", WAVES / 4, 1, 5, 16, 1'b1}
    };
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    #1 rst_n = 1'b0;
    repeat (3) tick();

    for (int p = 0; p < PHASES; p++) begin
      if (phases[p].reset) begin
        if (p != 0) begin
          `CHECK(max_flights >= 3 || CFG.stages < 3, $sformatf(
                "at most %0d waves in flight", max_flights));
          reset_in_flight();
        end
        // An offer in the first cycle after reset must wait for init.
        wave = random_wave();
        wave_valid = 1'b1;
        scrub_wave = wave;
        scrub_valid = 1'b1;
        scrub_period = 8'(phases[p].period);
        rst_n = 1'b1;
        #1;
        `CHECK(!init_done && !wave_ready && !scrub_ready, "init done or ready right after reset");
        wait_init();
        `CHECK(wave_valid && scrub_valid, "offer lost during init");
      end
      $display("-- %s", phases[p].name);
      scrub_period = 8'(phases[p].period);
      run_waves(phases[p].count, phases[p].engine_gap, phases[p].scrub_gap);
    end

    `CHECK(waves_done == accepted + scrub_accepted, $sformatf(
          "%0d waves done of %0d accepted", waves_done, accepted + scrub_accepted));
    `CHECK(scrub_done_count == scrub_accepted, $sformatf(
          "%0d scrubber waves done of %0d accepted", scrub_done_count, scrub_accepted));
    `CHECK(scrub_won > WAVES / 50, $sformatf("scrubber won its frame %0d times", scrub_won));
    `CHECK(write_won > 0, "no scrubber write went ahead of the engine outside its frame");
    `CHECK(late_offers > WAVES / 8, $sformatf("only %0d offers outside slot 0", late_offers));
    `CHECK(soon_raised > 0, "no engine offer raised in slot 0");
    `CHECK(reads_seen > 0, "no maintenance read seen");
    $display("waves %0d (scrubber %0d, %0d won against the engine, %0d by a write), operations %0d",
             waves_done, scrub_accepted, scrub_won, write_won, ops_seen);
    $display("%0d cycles", cycle);
    $display("most waves in flight %0d, late offers %0d", max_flights, late_offers);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_maint_seq failed");
    end
    $finish;
  end

endmodule
