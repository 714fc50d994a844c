// Simulation of the wave atomicity harness with random legal waves and lookups.
module tb
  import hem_pkg::*;
  import hem_proof_pkg::*;
;

  localparam hem_cfg_t CFG = HEM_CFG_PROOF;
  localparam int unsigned TRACK_W = 8;
  localparam int unsigned CYCLES = 600;
  localparam int unsigned TARGET_FRAME = 4;  // frame whose bubble the tracked lookups straddle

  logic                               clk;
  logic                               rst_n;
  hem_req_t        [             1:0] req;
  hem_ovf_result_t [             1:0] ovf_result;
  logic                               wave_valid;
  logic                               wave_soon;
  wave_ctl_t                          wave_ctl;
  hem_probe_t      [             1:0] wave_probe;
  logic                               scrub_valid;
  wave_ctl_t                          scrub_ctl;
  logic            [             7:0] scrub_period;
  logic            [             1:0] track_family;
  logic            [1:0][TRACK_W-1:0] track_key;
  logic            [1:0][  TAG_W-1:0] track_tag;
  logic                               track_wave;

  tb_formal_wave #(
      .CFG(CFG)
  ) u_harness (
      .clk           (clk),
      .rst_n         (rst_n),
      .req_i         (req),
      .ovf_result_i  (ovf_result),
      .wave_valid_i  (wave_valid),
      .wave_soon_i   (wave_soon),
      .wave_ctl_i    (wave_ctl),
      .wave_probe_i  (wave_probe),
      .scrub_valid_i (scrub_valid),
      .scrub_ctl_i   (scrub_ctl),
      .scrub_period_i(scrub_period),
      .track_family_i(track_family),
      .track_key_i   (track_key),
      .track_tag_i   (track_tag),
      .track_wave_i  (track_wave)
  );

  // The harness holds reset for its first cycle.
  assign rst_n = u_harness.started_q;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // STIMULUS
  function automatic wave_ctl_t random_ops(bit writes);
    wave_ctl_t ops;
    logic [5:0] used;
    ops  = '0;
    used = '0;
    for (int unsigned i = 0; i < WAVE_WRITES; i++) begin
      int unsigned pick;
      pick = $urandom_range(0, 5);
      if (writes && i == 0) pick = 0;
      if (writes && i == 1) pick = 2 + $urandom_range(0, 3);
      if (writes && i == 2) pick = 1;
      if (used[pick] || $urandom_range(0, 3) == 0 && !writes) continue;
      used[pick] = 1'b1;
      ops[i].valid = 1'b1;
      ops[i].op = ($urandom_range(0, 3) == 0 && !writes) ? MNT_READ : MNT_WRITE;
      ops[i].addr = 4'($urandom_range(0, 3));
      ops[i].root = '{valid: 1'($urandom), stage: STAGE_W'($urandom_range(0, 1)), ptr: PTR_W'($urandom_range(0, 5))};
      case (pick)
        0: ops[i].target = TGT_ROOT;
        1: ops[i].target = TGT_DEFAULT;
        default: begin
          ops[i].target = TGT_NODE;
          ops[i].family = 1'((pick - 2) / 2);
          ops[i].stage  = STAGE_W'((pick - 2) % 2);
        end
      endcase
    end
    return ops;
  endfunction

  function automatic hem_req_t random_req(int lane);
    hem_req_t r;
    r.tag    = TAG_W'($urandom);
    r.vrf    = VRF_W'($urandom_range(0, 3));
    r.family = 1'($urandom);
    r.key    = {$urandom, $urandom, $urandom, $urandom};
    if (r.tag == track_tag[lane]) r.tag = r.tag + 1'b1;
    if (r.family == track_family[lane]
        && (r.family ? r.key[KEY_W-1-:8] : r.key[7:0]) == track_key[lane]) begin
      r.key = r.key ^ {8'h01, 112'd0, 8'h01};
    end
    return r;
  endfunction

  function automatic hem_req_t tracked_req(int lane);
    hem_req_t r;
    r = random_req(lane);
    r.tag = track_tag[lane];
    r.family = track_family[lane];
    if (r.family) r.key[KEY_W-1-:8] = track_key[lane];
    else r.key[7:0] = track_key[lane];
    return r;
  endfunction

  int unsigned cycle;
  logic quiet;
  int passed;
  int failed;
  int offset[2];
  logic [1:0] sent;
  logic [1:0][3:0] known_seen;

  initial begin
    passed = 0;
    failed = 0;
    cycle = 0;
    sent = '0;
    known_seen = '0;
    for (int lane = 0; lane < 2; lane++) begin
      track_family[lane] = 1'($urandom);
      track_key[lane]    = TRACK_W'($urandom);
      track_tag[lane]    = TAG_W'($urandom);
      offset[lane]       = $urandom_range(0, 16) - 8;
    end
    scrub_period = 8'($urandom_range(0, 4));
    track_wave = 1'b0;
    wave_valid = 1'b0;
    wave_soon = 1'b0;
    wave_ctl = '0;
    wave_probe = '0;
    scrub_valid = 1'b0;
    scrub_ctl = '0;
    ovf_result = '0;
    for (int lane = 0; lane < 2; lane++) req[lane] = random_req(lane);

    repeat (CYCLES) begin
      @(negedge clk);
      cycle++;

      // Waves are held until taken. The target frame always offers an engine
      // wave that writes the root table, a node level and the default table.
      // Offers pending from earlier are taken in a quiet time before it, and
      // the scrubber stays out of its way.
      quiet = cycle >= 10 * TARGET_FRAME - 25 && cycle < 10 * TARGET_FRAME - 5;
      if (!wave_valid || wave_taken) begin
        wave_valid = cycle >= 10 * TARGET_FRAME - 5 && cycle < 10 * TARGET_FRAME
            || $urandom_range(0, 2) == 0 && !quiet;
        wave_ctl = random_ops(cycle >= 10 * TARGET_FRAME - 5 && cycle < 10 * TARGET_FRAME);
        wave_probe = '0;
      end
      if (!scrub_valid || scrub_taken) begin
        scrub_valid = $urandom_range(0, 3) == 0 && (cycle < 10 * TARGET_FRAME - 25
            || cycle > 10 * TARGET_FRAME + 2);
        scrub_ctl = random_ops(1'b0);
      end
      wave_soon = 1'($urandom);
      track_wave = cycle >= 10 * TARGET_FRAME - 1 && cycle <= 10 * TARGET_FRAME + 1;
      for (int lane = 0; lane < 2; lane++) begin
        req[lane] = random_req(lane);
        if (!sent[lane] && int'(cycle) >= 10 * TARGET_FRAME + offset[lane]
            && u_harness.req_ready[lane]) begin
          req[lane]  = tracked_req(lane);
          sent[lane] = 1'b1;
        end
      end
    end

    // Each tracked lookup must have met the wave on at least two levels.
    for (int lane = 0; lane < 2; lane++) begin
      if (sent[lane] && $countones(known_seen[lane]) >= 2) begin
        passed++;
      end else begin
        failed++;
        $error("lane %0d: tracked lookup met the wave on levels %b only", lane, known_seen[lane]);
      end
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "wave: %0d checks failed", failed);
    $finish;
  end

  // Offers taken at the last edge, and every cycle out of reset counted as
  // one check of each harness assertion.
  logic wave_taken;
  logic scrub_taken;

  always @(posedge clk) begin
    wave_taken  <= wave_valid && u_harness.wave_ready;
    scrub_taken <= scrub_valid && u_harness.scrub_ready;
    if (rst_n) begin
      passed <= passed + 1;
      known_seen[0] <= known_seen[0] | u_harness.g_lane[0].g_tracked.u_check.known;
      known_seen[1] <= known_seen[1] | u_harness.g_lane[1].g_tracked.u_check.known;
    end
  end

endmodule
