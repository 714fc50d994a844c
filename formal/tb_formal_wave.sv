// Proof harness of wave atomicity: the sequencer and both lanes under full lookup traffic.
module tb_formal_wave
  import hem_pkg::*;
  import hem_proof_pkg::*;
#(
    parameter hem_cfg_t CFG = HEM_CFG_PROOF,
    parameter int unsigned TRACKED = 2,  // lanes with a tracked lookup
    localparam int unsigned SLOT_W = $clog2(CFG.frame_len),
    localparam int unsigned TRACK_W = (CFG.key_w4 > CFG.key_w6) ? CFG.key_w4 : CFG.key_w6
) (
    input logic                               clk,
    input logic                               rst_n,
    input hem_req_t        [             1:0] req_i,
    input hem_ovf_result_t [             1:0] ovf_result_i,
    input logic                               wave_valid_i,
    input logic                               wave_soon_i,     // any hint, right or wrong
    input wave_ctl_t                          wave_ctl_i,
    input hem_probe_t      [             1:0] wave_probe_i,
    input logic                               scrub_valid_i,
    input wave_ctl_t                          scrub_ctl_i,
    input logic            [             7:0] scrub_period_i,
    input logic            [             1:0] track_family_i,  // tracked lookup of each lane
    input logic            [1:0][TRACK_W-1:0] track_key_i,
    input logic            [1:0][  TAG_W-1:0] track_tag_i,
    input logic                               track_wave_i     // take the wave accepted now
);

  localparam int unsigned STAGES = CFG.stages;
  localparam int unsigned LEVELS = STAGES + 2;  // root table, node levels, default table
  localparam int unsigned LATENCY = lookup_latency(CFG);
  localparam int unsigned DONE = off_stage(STAGES);

  // WAVES
  // Node, default and overflow words are written as zero. Their contents
  // steer where a later lookup reads, never whether or when, and a zero
  // word carries valid check bits.
  hem_wave_t wave_i;
  hem_wave_t scrub_wave_i;

  always_comb begin
    wave_i       = '0;
    scrub_wave_i = '0;
    wave_i.probe = wave_probe_i;
    for (int unsigned i = 0; i < WAVE_WRITES; i++) begin
      wave_i.ops[i].valid        = wave_ctl_i[i].valid;
      wave_i.ops[i].op           = wave_ctl_i[i].op;
      wave_i.ops[i].target       = wave_ctl_i[i].target;
      wave_i.ops[i].family       = wave_ctl_i[i].family;
      wave_i.ops[i].stage        = wave_ctl_i[i].stage;
      wave_i.ops[i].addr         = PTR_W'(wave_ctl_i[i].addr);
      wave_i.ops[i].root         = wave_ctl_i[i].root;
      scrub_wave_i.ops[i].valid  = scrub_ctl_i[i].valid;
      scrub_wave_i.ops[i].op     = scrub_ctl_i[i].op;
      scrub_wave_i.ops[i].target = scrub_ctl_i[i].target;
      scrub_wave_i.ops[i].family = scrub_ctl_i[i].family;
      scrub_wave_i.ops[i].stage  = scrub_ctl_i[i].stage;
      scrub_wave_i.ops[i].addr   = PTR_W'(scrub_ctl_i[i].addr);
      scrub_wave_i.ops[i].root   = scrub_ctl_i[i].root;
    end
  end

  // FRAME AND SEQUENCER
  logic [SLOT_W-1:0] slot;
  logic init_done;
  logic wave_ready;
  logic scrub_ready;
  hem_probe_t [1:0] probe;
  hem_mnt_root_t mnt_root;
  hem_mnt_default_t mnt_default;
  hem_mnt_node_t [1:0][MAX_STAGES-1:0] mnt_node;

  hem_frame #(
      .CFG(CFG)
  ) u_frame (
      .clk   (clk),
      .rst_n (rst_n),
      .slot_o(slot)
  );

  // verilator lint_off PINCONNECTEMPTY
  hem_maint_seq #(
      .CFG(CFG)
  ) u_seq (
      .clk           (clk),
      .rst_n         (rst_n),
      .slot_i        (slot),
      .init_done_o   (init_done),
      .wave_valid_i  (wave_valid_i),
      .wave_soon_i   (wave_soon_i),
      .wave_ready_o  (wave_ready),
      .wave_i        (wave_i),
      .wave_id_o     (),
      .wave_done_o   (),
      .wave_done_id_o(),
      .scrub_valid_i (scrub_valid_i),
      .scrub_ready_o (scrub_ready),
      .scrub_wave_i  (scrub_wave_i),
      .scrub_period_i(scrub_period_i),
      .scrub_done_o  (),
      .probe_o       (probe),
      .mnt_root_o    (mnt_root),
      .mnt_default_o (mnt_default),
      .mnt_node_o    (mnt_node),
      .mnt_ovf_o     (),
      .ovf_probe_o   ()
  );

  // LANES
  // Both lanes are offered a lookup in every cycle.
  logic [1:0] req_ready;
  logic [1:0] accept;
  logic [1:0] lookup_mark;
  logic [1:0][LEVELS-1:0] read;
  logic [LEVELS-1:0] write[2];
  logic [1:0] family_q;
  logic [1:0][TRACK_W-1:0] key_q;
  logic [1:0][TAG_W-1:0] tag_q;
  logic wave_mark;

  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    hem_lane #(
        .CFG(CFG)
    ) u_lane (
        .clk          (clk),
        .rst_n        (rst_n),
        .slot_i       (slot),
        .init_done_i  (init_done),
        .req_valid_i  (1'b1),
        .req_ready_o  (req_ready[lane]),
        .req_i        (req_i[lane]),
        .rsp_valid_o  (),
        .rsp_o        (),
        .probe_i      (probe[lane]),
        .probe_rsp_o  (),
        .mnt_root_i   (mnt_root),
        .tap_root_o   (),
        .mnt_default_i(mnt_default),
        .tap_default_o(),
        .mnt_node_i   (mnt_node),
        .tap_node_o   (),
        .ovf_query_o  (),
        .ovf_result_i (ovf_result_i[lane]),
        .ctr_valid_i  (1'b0),
        .ctr_vrf_i    ('0),
        .ctr_clear_i  (1'b0),
        .ctr_done_o   (),
        .ctr_hit_o    (),
        .ctr_miss_o   (),
        .ctr_error_o  (),
        .ecc_event_o  ()
    );

    // TRACKED LOOKUP
    // The lane's tracked lookup is the one request with the tracked family,
    // tree key and tag. Family and key follow it down the stages, and the
    // tag follows it to the default table.
    logic [ADDR_W-1:0] track_addr;
    logic [TRACK_W-1:0] req_bits;

    assign accept[lane] = req_ready[lane];
    assign req_bits = req_i[lane].family ? TRACK_W'(req_i[lane].key[KEY_W-1-:CFG.key_w6])
        : TRACK_W'(req_i[lane].key[CFG.key_w4-1:0]);
    assign lookup_mark[lane] = accept[lane] && req_i[lane].family == family_q[lane]
        && req_bits == key_q[lane];
    assign track_addr = ADDR_W'(key_q[lane]);

    assign read[lane][0] = u_lane.u_ingress.acc_valid_q
        && u_lane.u_ingress.acc_family_q == family_q[lane]
        && u_lane.u_ingress.tree_key == track_addr;
    for (genvar s = 0; s < STAGES; s++) begin : g_level
      assign read[lane][1+s] = u_lane.g_stage[s].g_used.u_stage.pipe_read[family_q[lane]]
          && u_lane.pipe[s].valid && u_lane.pipe[s].key == track_addr;
      assign write[lane][1+s] = mnt_node[family_q[lane]][s].op == MNT_WRITE;
    end
    assign read[lane][LEVELS-1] = u_lane.u_result.dflt_read && u_lane.u_result.side_valid_i
        && u_lane.u_result.side_family_i == family_q[lane]
        && u_lane.u_result.side_tag_i == tag_q[lane];
    assign write[lane][0] = mnt_root.op == MNT_WRITE;
    assign write[lane][LEVELS-1] = mnt_default.op == MNT_WRITE;

    if (lane < TRACKED) begin : g_tracked
      hem_wave_check #(
          .LEVELS    (LEVELS),
          .READ_LIFE (LATENCY),
          .WRITE_LIFE(DONE)
      ) u_check (
          .clk          (clk),
          .rst_n        (rst_n),
          .lookup_mark_i(lookup_mark[lane]),
          .wave_mark_i  (wave_mark),
          .read_i       (read[lane]),
          .write_i      (write[lane])
      );
    end
  end
  // verilator lint_on PINCONNECTEMPTY

  // TRACKED WAVE
  // Any wave the sequencer takes, from the engine or the scrubber.
  assign wave_mark = track_wave_i && (u_seq.accept_wave || u_seq.accept_scrub);

  // RESET
  // The proof starts from this register's initial value, which holds the
  // reset for the first cycle only.
  // verilator lint_off PROCASSINIT
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end
  // verilator lint_on PROCASSINIT

  // ENVIRONMENT
  // The tracked identities are fixed, and each belongs to one request only.
  // Nothing is taken in the reset cycle, so the rules start after it.
  logic [1:0] tracked_seen_q;
  logic wave_held_q;
  wave_ctl_t wave_q;
  hem_probe_t [1:0] wave_probe_q;
  logic scrub_held_q;
  wave_ctl_t scrub_wave_q;
  logic [7:0] scrub_period_q;

  always_ff @(posedge clk) begin
    family_q       <= track_family_i;
    key_q          <= track_key_i;
    tag_q          <= track_tag_i;
    scrub_period_q <= scrub_period_i;
    wave_held_q    <= rst_n && wave_valid_i && !wave_ready;
    wave_q         <= wave_ctl_i;
    wave_probe_q   <= wave_probe_i;
    scrub_held_q   <= rst_n && scrub_valid_i && !scrub_ready;
    scrub_wave_q   <= scrub_ctl_i;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracked_seen_q <= '0;
    end else begin
      tracked_seen_q <= tracked_seen_q | lookup_mark;
    end
  end

  function automatic logic ops_ok(hem_wave_t wave);
    logic ok;
    ok = 1'b1;
    for (int unsigned i = 0; i < WAVE_WRITES; i++) begin
      if (wave.ops[i].valid) begin
        if (wave.ops[i].target == TGT_NODE && !(wave.ops[i].op inside {MNT_READ, MNT_WRITE}
            && 32'(wave.ops[i].stage) < STAGES)) begin
          ok = 1'b0;
        end
        if (wave.ops[i].target != TGT_NODE && wave.ops[i].op == MNT_NONE) begin
          ok = 1'b0;
        end
        for (int unsigned j = i + 1; j < WAVE_WRITES; j++) begin
          if (wave.ops[j].valid && wave.ops[j].target == wave.ops[i].target
              && (wave.ops[i].target != TGT_NODE || (wave.ops[j].family == wave.ops[i].family
              && wave.ops[j].stage == wave.ops[i].stage))) begin
            ok = 1'b0;
          end
        end
      end
    end
    return ok;
  endfunction

  // The rules are sampled at the clock so that a simulation changing its
  // inputs between edges meets them as the proof does.
  logic [1:0] lane_ok;

  always_comb begin
    for (int unsigned lane = 0; lane < 2; lane++) begin
      lane_ok[lane] = !(lookup_mark[lane] && tracked_seen_q[lane])
          && (!accept[lane] || ((req_i[lane].tag == tag_q[lane]) == lookup_mark[lane]));
    end
  end

  assume property (@(posedge clk) rst_n == started_q);
  assume property (@(posedge clk) !started_q
      || (track_family_i == family_q && track_key_i == key_q && track_tag_i == tag_q));
  assume property (@(posedge clk) !started_q || scrub_period_i == scrub_period_q);
  assume property (@(posedge clk) !started_q || !wave_held_q
      || (wave_valid_i && wave_ctl_i == wave_q && wave_probe_i == wave_probe_q));
  assume property (@(posedge clk) !started_q || !scrub_held_q
      || (scrub_valid_i && scrub_ctl_i == scrub_wave_q));
  assume property (@(posedge clk) !started_q || !wave_valid_i || ops_ok(wave_i));
  assume property (@(posedge clk) !started_q || !scrub_valid_i || ops_ok(scrub_wave_i));
  assume property (@(posedge clk) !started_q || lane_ok == '1);

  // INVARIANTS
  // The checker holds a lookup only once the lane has taken the tracked
  // request, and the frame counter stays within its frame.
  always_comb begin
    if (rst_n) begin
      assert (32'(slot) < CFG.frame_len);
    end
  end

  for (genvar lane = 0; lane < TRACKED; lane++) begin : g_seen
    always_comb begin
      if (rst_n) begin
        assert (!g_lane[lane].g_tracked.u_check.lookup_marked_q || tracked_seen_q[lane]);
      end
    end
  end

endmodule
