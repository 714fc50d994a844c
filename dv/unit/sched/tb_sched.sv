// Unit testbench of the update scheduler against a model of its rules.
module tb;
  import hem_pkg::*;

`ifdef TB_CFG_FULL
  localparam hem_cfg_t CFG = HEM_CFG_FULL;
`else
  localparam hem_cfg_t CFG = HEM_CFG_REDUCED;
`endif
  localparam int P = CFG.partitions;
  localparam int QCAP = CFG.queue_depth;
  localparam int FRAME = CFG.frame_len;

  // Cycles from the end of a step to the next grant of a partition alone,
  // the specification's limit of one frame.
  localparam int IDLE_LIMIT = FRAME;
  // Scheduling cycles between the end of one step and the next grant.
  localparam int OVERHEAD = 12;
  // Cycles without commands after which a partition holds no credit, its
  // last charge included.
  localparam int EMPTY_CYCLES = 8;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // DUT
  logic [P-1:0] queue_valid;
  hem_cmd_t [P-1:0] queue_head;
  logic [P-1:0] queue_pop;
  logic [P-1:0][WEIGHT_W-1:0] weight;
  logic [WEIGHT_W-1:0] max_weight;
  logic [P-1:0][RING_IDX_W-1:0] cpl_free;
  logic cpl_valid;
  logic [PART_W-1:0] cpl_partition;
  logic grant_valid;
  logic grant_ready;
  hem_grant_t grant;
  logic step_valid;
  hem_step_t step;
  hem_vrf_use_t [P-1:0] suspended_vrf;
  logic others_eligible;

  hem_sched #(
      .CFG(CFG)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .queue_valid_i    (queue_valid),
      .queue_head_i     (queue_head),
      .queue_pop_o      (queue_pop),
      .weight_i         (weight),
      .max_weight_i     (max_weight),
      .cpl_free_i       (cpl_free),
      .cpl_valid_i      (cpl_valid),
      .cpl_partition_i  (cpl_partition),
      .grant_valid_o    (grant_valid),
      .grant_ready_i    (grant_ready),
      .grant_o          (grant),
      .step_valid_i     (step_valid),
      .step_i           (step),
      .others_wait_o    (others_eligible),
      .suspended_vrf_o  (suspended_vrf)
  );

  // CHECK COUNTS
  int passed = 0;
  int failed = 0;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %0t: %s", $time, what);
    end
  endfunction

  // COMMANDS
  // A command is named by its partition and sequence number. Its VRF, its
  // number of steps and its step cost follow from the name.
  int unsigned multi_step;  // 1: one to three steps per command, 2: six steps
  int unsigned max_frames[P];
  int unsigned fixed_frames;  // nonzero: every step costs this many frames
  int unsigned frame_cycles;  // engine cycles per charged frame

  function automatic int unsigned mix(int unsigned p, int unsigned seq);
    int unsigned x;
    x = (p + 1) * 32'h9e3779b1 ^ (seq * 32'h85ebca6b);
    x = x ^ (x >> 13);
    return x * 32'hc2b2ae35;
  endfunction

  function automatic hem_cmd_t make_cmd(int unsigned p, int unsigned seq);
    hem_cmd_t cmd;
    cmd = '0;
    cmd.cookie = {32'(p), 32'(seq)};
    cmd.opcode = OP_INSERT;
    cmd.vrf = VRF_W'(mix(p, seq));
    cmd.prefix = {4{mix(p, seq + 7)}};
    return cmd;
  endfunction

  function automatic int unsigned steps_of(int unsigned p, int unsigned seq);
    if (multi_step == 2) return 6;
    return multi_step != 0 ? 1 + mix(p, seq) % 3 : 1;
  endfunction

  function automatic logic [ADDR_W-1:0] cursor_of(int unsigned p, int unsigned seq,
                                                  int unsigned step_index);
    return {32'(mix(p, seq)), 32'(step_index)};
  endfunction

  // QUEUES
  int unsigned q_head[P];
  int unsigned q_tail[P];
  int unsigned push_budget[P];  // commands still to push
  int unsigned push_gap[P];  // cycles between pushes, 0 keeps the queue full
  bit one_at_a_time[P];  // push push_gap cycles after the last command finished
  int unsigned push_wait[P];
  int unsigned push_cycle[P][int unsigned];
  int unsigned free_since[P];  // cycle at which the last command finished

  int unsigned cycle;
  int pop_due;  // partition whose pop is due in this cycle, -1 for none

  always_comb begin
    for (int p = 0; p < P; p++) begin
      queue_valid[p] = q_tail[p] != q_head[p];
      queue_head[p]  = make_cmd(p, q_head[p]);
    end
  end

  // COMPLETION RING
  int unsigned ring_cap[P];
  int unsigned ring_used[P];  // written or buffered, not read by the host
  int unsigned pending_cpl[P];  // finished, not yet taken by the ring
  int unsigned started[P];  // first grant given, completion not yet taken
  int unsigned completed[P];
  bit drain_on[P];
  int unsigned cpl_rr;

  always_comb begin
    for (int p = 0; p < P; p++) begin
      cpl_free[p] = RING_IDX_W'(ring_cap[p] - ring_used[p]);
    end
  end

  // ENGINE MODEL STATE
  bit out_valid[P];
  bit out_susp[P];
  int unsigned out_seq[P];
  int unsigned out_step[P];
  logic [ADDR_W-1:0] out_cursor[P];
  bit engine_busy;
  int unsigned engine_left;
  int unsigned engine_part;
  int unsigned engine_frames;
  int unsigned ready_percent;

  // MEASUREMENTS
  int unsigned grants[P];
  int unsigned frames_served[P];
  int unsigned wait_steps[P];
  int unsigned worst_wait_steps[P];
  int unsigned worst_wait_cycles[P];
  int unsigned last_step_end;
  int unsigned idle_worst;
  bit idle_check;
  int unsigned cmax;  // largest step cost in frames of the current phase
  bit fresh[P];  // holds no credit and no debt
  int unsigned empty_cycles[P];  // cycles without a queued or running command
  int unsigned others_grants[P];  // grants to other partitions since its last step
  bit [P-1:0] others_granted[P];  // those partitions
  int unsigned debt_rounds[P];  // rounds that repay its last step at most

  function automatic bit model_eligible(int p);
    return out_susp[p] || (!out_valid[p] && q_tail[p] != q_head[p]
                           && started[p] < ring_cap[p] - ring_used[p]);
  endfunction

  function automatic int unsigned ceil_ratio(int unsigned a, int unsigned b);
    int unsigned r;
    r = 0;
    while (r * b < a) r++;
    return r;
  endfunction

  // Steps of others that an eligible partition may see before its grant: the
  // rounds its credit needs plus the round in progress when it joined.
  function automatic int unsigned step_bound(int p);
    int unsigned w;
    w = (weight[p] == 0) ? 1 : int'(weight[p]);
    return (P - 1) * (ceil_ratio(cmax * max_weight, w) + 2);
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle         <= 0;
      grant_ready   <= 1'b0;
      step_valid    <= 1'b0;
      step          <= '0;
      cpl_valid     <= 1'b0;
      cpl_partition <= '0;
      engine_busy   <= 1'b0;
      engine_left   <= 0;
      engine_part   <= 0;
      engine_frames <= 0;
      cpl_rr        <= 0;
      pop_due       <= -1;
      for (int p = 0; p < P; p++) begin
        q_head[p] <= 0;
        q_tail[p] <= 0;
        push_wait[p] <= 0;
        ring_used[p] <= 0;
        pending_cpl[p] <= 0;
        started[p] <= 0;
        completed[p] <= 0;
        out_valid[p] <= 1'b0;
        out_susp[p] <= 1'b0;
        out_seq[p] <= 0;
        out_step[p] <= 0;
        out_cursor[p] <= '0;
        grants[p] <= 0;
        frames_served[p] <= 0;
        wait_steps[p] <= 0;
        free_since[p] <= 0;
        fresh[p] <= 1'b1;
        empty_cycles[p] <= 0;
        others_grants[p] <= 0;
        others_granted[p] <= '0;
        debt_rounds[p] <= 0;
      end
    end else begin
      int started_delta[P];
      int pending_delta[P];
      bit handshake;
      int gp;

      cycle <= cycle + 1;
      for (int p = 0; p < P; p++) begin
        started_delta[p] = 0;
        pending_delta[p] = 0;
      end

      // feeders
      for (int p = 0; p < P; p++) begin
        if (push_wait[p] != 0) begin
          push_wait[p] <= push_wait[p] - 1;
        end else if (push_budget[p] != 0 && q_tail[p] - q_head[p] < QCAP
                     && !(one_at_a_time[p] && (q_tail[p] != q_head[p] || out_valid[p]))) begin
          push_cycle[p][q_tail[p]] = cycle + 1;
          q_tail[p] <= q_tail[p] + 1;
          push_budget[p] <= push_budget[p] - 1;
          push_wait[p] <= push_gap[p];
        end
      end

      // pops, one cycle after each first grant
      check(queue_pop == ((pop_due >= 0) ? P'(1) << pop_due : '0), $sformatf(
            "pops %b, model expects partition %0d", queue_pop, pop_due));
      for (int p = 0; p < P; p++) begin
        if (queue_pop[p]) begin
          check(q_tail[p] != q_head[p], $sformatf("pop of empty queue %0d", p));
          q_head[p] <= q_head[p] + 1;
        end
      end
      pop_due <= (grant_valid && grant_ready && !grant.ctx.valid) ? int'(grant.partition) : -1;

      // grants
      grant_ready <= ($urandom % 100) < ready_percent;
      handshake = grant_valid && grant_ready;
      gp = int'(grant.partition);
      if (handshake) begin
        int p;
        p = gp;
        check(p < P, "grant partition in range");
        check(!engine_busy, "grant while a step is outstanding");
        check(model_eligible(p), $sformatf("grant to ineligible partition %0d", p));
        if (!grant.ctx.valid) begin
          int unsigned since;
          check(!out_valid[p], $sformatf("partition %0d started a command out of order", p));
          check(grant.cmd == make_cmd(p, q_head[p]), $sformatf(
                "partition %0d granted a command that is not its head", p));
          check(started[p] < ring_cap[p] - ring_used[p], $sformatf(
                "partition %0d started without a completion place", p));
          out_valid[p] <= 1'b1;
          out_seq[p]   <= q_head[p];
          out_step[p]  <= 0;
          started_delta[p] += 1;
          since = push_cycle[p][q_head[p]];
          if (free_since[p] > since) since = free_since[p];
          if (cycle - since > worst_wait_cycles[p]) worst_wait_cycles[p] <= cycle - since;
          push_cycle[p].delete(q_head[p]);
        end else begin
          check(out_valid[p] && out_susp[p], $sformatf("resume of partition %0d with no context", p
                ));
          check(grant.cmd == make_cmd(p, out_seq[p]), $sformatf(
                "partition %0d resumed the wrong command", p));
          check(grant.ctx.next_key == out_cursor[p], $sformatf(
                "partition %0d resumed at the wrong cursor", p));
          check(grant.ctx.value == '{len: CODE_W'(p), next_hop: NH_W'(out_cursor[p])}, $sformatf(
                "partition %0d resumed with the wrong walk value", p));
        end
        out_susp[p] <= 1'b0;
        if (idle_check && cycle - last_step_end > idle_worst) begin
          idle_worst <= cycle - last_step_end;
        end
        engine_busy <= 1'b1;
        engine_part <= p;
        engine_frames <= fixed_frames != 0 ? fixed_frames : 1 + $urandom % max_frames[p];
        engine_left <= 0;
        grants[p] <= grants[p] + 1;
        for (int q = 0; q < P; q++) begin
          if (q != p && model_eligible(q)) begin
            if (wait_steps[q] + 1 > worst_wait_steps[q]) worst_wait_steps[q] <= wait_steps[q] + 1;
            check(
                wait_steps[q] + 1 <= step_bound(q), $sformatf(
                "partition %0d saw %0d other steps, bound %0d", q, wait_steps[q] + 1, step_bound(q)
                ));
          end
        end
      end

      // waiting counts
      for (int q = 0; q < P; q++) begin
        if (!model_eligible(q) || (handshake && gp == q)) begin
          wait_steps[q] <= 0;
        end else if (handshake) begin
          wait_steps[q] <= wait_steps[q] + 1;
        end
      end

      // Credit known to be zero. A partition without commands loses its
      // credit and keeps its debt, and every round start repays at least one
      // weight of it. Each round gives every other partition one grant at
      // most, so once the others granted since have had one grant each for
      // every round the last charge needs, and one more round, the debt is
      // gone.
      for (int p = 0; p < P; p++) begin
        if (out_valid[p] || q_tail[p] != q_head[p] || (engine_busy && int'(engine_part) == p)) begin
          empty_cycles[p] <= 0;
        end else if (empty_cycles[p] < EMPTY_CYCLES) begin
          empty_cycles[p] <= empty_cycles[p] + 1;
        end
        if (handshake && gp == p) begin
          fresh[p] <= 1'b0;
          others_grants[p] <= 0;
          others_granted[p] <= '0;
        end else begin
          if (handshake && others_grants[p] < 1000000) begin
            others_grants[p] <= others_grants[p] + 1;
            others_granted[p][gp] <= 1'b1;
          end
          if (empty_cycles[p] >= EMPTY_CYCLES
              && (debt_rounds[p] == 0 || others_grants[p] >= ((others_granted[p] == '0) ? 1
                  : $countones(others_granted[p])) * (debt_rounds[p] + 1))) begin
            fresh[p] <= 1'b1;
          end
        end
      end

      // steps
      step_valid <= 1'b0;
      if (engine_busy) begin
        if (engine_left + 1 >= engine_frames * frame_cycles) begin
          int p;
          bit finished;
          p = engine_part;
          finished = out_step[p] + 1 == steps_of(p, out_seq[p]);
          step_valid <= 1'b1;
          step.partition <= PART_W'(p);
          step.frames <= FRAMES_W'(engine_frames);
          step.finished <= finished;
          step.ctx <= '{
              valid: 1'b1,
              next_key: cursor_of(p, out_seq[p], out_step[p] + 1),
              phase: 8'h5a,
              value: '{len: CODE_W'(p), next_hop: NH_W'(cursor_of(p, out_seq[p], out_step[p] + 1))}
          };
          out_cursor[p] <= cursor_of(p, out_seq[p], out_step[p] + 1);
          debt_rounds[p] <= ceil_ratio(engine_frames * max_weight,
                                       (weight[p] == 0) ? 1 : int'(weight[p]));
          out_step[p] <= out_step[p] + 1;
          frames_served[p] <= frames_served[p] + engine_frames;
          if (finished) begin
            out_valid[p] <= 1'b0;
            pending_delta[p] += 1;
            free_since[p] <= cycle + 1;
            if (one_at_a_time[p]) push_wait[p] <= push_gap[p];
          end else begin
            out_susp[p] <= 1'b1;
          end
          engine_busy   <= 1'b0;
          last_step_end <= cycle + 1;
        end else begin
          engine_left <= engine_left + 1;
        end
      end

      // ring: take one completion
      cpl_valid <= 1'b0;
      if ($urandom % 4 != 0) begin
        for (int i = 0; i < P; i++) begin
          int p;
          p = (cpl_rr + i) % P;
          if (pending_cpl[p] != 0) begin
            cpl_valid <= 1'b1;
            cpl_partition <= PART_W'(p);
            cpl_rr <= (p + 1) % P;
            pending_delta[p] -= 1;
            break;
          end
        end
      end

      // ring: the taken completion claims its place, the host reads
      for (int p = 0; p < P; p++) begin
        int taken;
        int read;
        taken = (cpl_valid && int'(cpl_partition) == p) ? 1 : 0;
        read  = (drain_on[p] && ring_used[p] != 0 && $urandom % 3 == 0) ? 1 : 0;
        ring_used[p] <= ring_used[p] + taken - read;
        started_delta[p] -= taken;
        completed[p] <= completed[p] + taken;
        started[p] <= started[p] + started_delta[p];
        pending_cpl[p] <= pending_cpl[p] + pending_delta[p];
      end

      // exposed context VRFs
      for (int p = 0; p < P; p++) begin
        check(
            suspended_vrf[p].valid == out_valid[p]
              || (step_valid && int'(step.partition) == p && step.finished),
            $sformatf(
            "partition %0d context flag %0d, model %0d", p, suspended_vrf[p].valid, out_valid[p]));
        if (out_valid[p]) begin
          check(suspended_vrf[p].vrf == make_cmd(p, out_seq[p]).vrf, $sformatf(
                "partition %0d context VRF", p));
        end
      end
    end
  end

  // OTHERS WAITING
  // While a step runs the flag tells whether another partition could take the
  // next grant, that is, whether it is eligible and one more round of credit
  // leaves it positive. The model holds no credits, so it checks the cases
  // that follow from the rules alone: the flag is clear with no other
  // partition eligible, and set while an eligible partition has had no grant
  // since it was last without commands, as it then holds no credit. The flag
  // lags the model by a few cycles, so it is compared once the model has held
  // for OTHERS_LAG cycles, and it must be clear once no step has run for that
  // long.
  //
  // With pair_check set, two partitions run at the largest weight with steps
  // of four frames. A step is charged more than the credit at its grant plus
  // one weight, so a partition that takes a grant while the flag shows the
  // other waiting leaves that one waiting without credit in its own step: the
  // flag is never set in two steps in a row.
  localparam int OTHERS_LAG = 4;
  bit pair_check = 0;
  int others_model = 0;
  int unsigned others_held = 0;
  int unsigned engine_idle = 0;
  int unsigned others_seen[3] = '{0, 0, 0};
  int unsigned pair_steps[2] = '{0, 0};  // steps without and with the flag
  bit pair_flag = 0;  // flag seen in the running step
  bit pair_last = 0;  // flag seen in the step before
  bit busy_last = 0;
  int unsigned others_wrong = 0;

  always @(posedge clk) begin
    bit any;
    bit sure;
    int now;
    bit wrong;
    any  = 0;
    sure = 0;
    for (int q = 0; q < P; q++) begin
      if (engine_busy && q != int'(engine_part) && model_eligible(q)) begin
        any = 1;
        if (fresh[q]) sure = 1;
      end
    end
    // 0 clear, 1 set, 2 either
    now = !any ? 0 : sure ? 1 : 2;
    wrong = 0;
    if (!rst_n) begin
      others_held = 0;
      engine_idle = 0;
      pair_flag   = 0;
      pair_last   = 0;
      busy_last   = 0;
    end else begin
      others_held = (engine_busy && now == others_model) ? others_held + 1 : 0;
      engine_idle = engine_busy ? 0 : engine_idle + 1;
      if (others_held >= OTHERS_LAG) begin
        others_seen[now]++;
        if (now != 2 && others_eligible != now[0]) wrong = 1;
      end
      if (engine_idle >= OTHERS_LAG && others_eligible) wrong = 1;
      if (pair_check) begin
        if (engine_busy && others_eligible) pair_flag = 1;
        if (busy_last && !engine_busy) begin
          pair_steps[pair_flag]++;
          if (pair_flag && pair_last) begin
            wrong = 1;
            $display("FAIL %0t: others waiting flag set in two steps in a row", $time);
          end
          pair_last = pair_flag;
          pair_flag = 0;
        end
      end
      busy_last = engine_busy;
    end
    if (wrong) begin
      others_wrong++;
      if (others_wrong <= 5) begin
        $display("FAIL %0t: others waiting flag %0d, model %0d, step of %0d %s", $time,
                 others_eligible, now, engine_part, engine_busy ? "running" : "not running");
      end
    end
    others_model = now;
  end

  // PHASES
  task automatic start_phase(string name);
    $display("-- %s", name);
    rst_n = 1'b0;
    multi_step = 0;
    fixed_frames = 0;
    frame_cycles = 2;
    ready_percent = 70;
    idle_check = 0;
    idle_worst = 0;
    pair_check = 0;
    cmax = 4;
    max_weight = 8'd16;
    for (int p = 0; p < P; p++) begin
      weight[p] = 8'd16;
      max_frames[p] = 4;
      push_budget[p] = 0;
      push_gap[p] = 0;
      one_at_a_time[p] = 0;
      ring_cap[p] = 64;
      drain_on[p] = 1'b1;
      worst_wait_steps[p] = 0;
      worst_wait_cycles[p] = 0;
      push_cycle[p].delete();
    end
  endtask

  task automatic release_reset();
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic run_until_done(int unsigned limit);
    int unsigned n;
    n = 0;
    forever begin
      bit done;
      @(posedge clk);
      done = 1;
      for (int p = 0; p < P; p++) begin
        if (push_budget[p] != 0 || q_tail[p] != q_head[p] || out_valid[p] || pending_cpl[p] != 0) begin
          done = 0;
        end
      end
      n++;
      if (done) begin
        repeat (4) @(posedge clk);
        break;
      end
      if (n == limit) begin
        check(0, "run did not finish in time");
        break;
      end
    end
  endtask

  function automatic int unsigned total_pushed(int p);
    return q_tail[p];
  endfunction

  // Backlogged partitions share frames in proportion to their weights, up to
  // the lag that the deficit bounds allow: a deficit lies between minus one
  // step charge and twice that, and one more round covers a step in flight.
  task automatic phase_shares();
    real norm[P];
    real lo;
    real hi;
    real lag;
    int unsigned wmin;
    start_phase("shares under random weights and step costs");
    max_weight = 8'd200;
    cmax = 4;
    multi_step = 1;
    wmin = 255;
    for (int p = 0; p < P; p++) begin
      weight[p] = 8'(50 + $urandom % 151);
      if (int'(weight[p]) < wmin) wmin = int'(weight[p]);
      max_frames[p]  = 1 + $urandom % 4;
      push_budget[p] = 100000;
    end
    release_reset();
    repeat (40000) @(posedge clk);
    lo = 1.0e30;
    hi = 0.0;
    for (int p = 0; p < P; p++) begin
      norm[p] = real'(frames_served[p]) * real'(max_weight) / real'(weight[p]);
      if (norm[p] < lo) lo = norm[p];
      if (norm[p] > hi) hi = norm[p];
      $display("   partition %0d weight %0d frames %0d steps %0d worst wait %0d steps", p,
               weight[p], frames_served[p], grants[p], worst_wait_steps[p]);
    end
    lag = 2.0 * (2.0 * real'(cmax) * real'(max_weight) / real'(wmin) + 3.0);
    $display("   normalised service from %0.1f to %0.1f rounds, allowed lag %0.1f", lo, hi, lag);
    check(lo > 500.0, "enough rounds for a share check");
    check(hi - lo <= lag, "shares follow the weights");
    for (int p = 0; p < P; p++) push_budget[p] = 0;
    run_until_done(100000);
  endtask

  // One partition's steps run up to 1,500 frames, past what eight bits can
  // count, and the others' up to four. Shares in frames must still follow the
  // weights, which holds only if every step is charged its real frames.
  task automatic phase_long_steps();
    real norm[P];
    real lo;
    real hi;
    real lag;
    start_phase("shares with steps past 255 frames");
    max_weight = 8'd16;
    cmax = 1500;
    for (int p = 0; p < P; p++) begin
      weight[p] = 8'd16;
      max_frames[p] = p == 0 ? 1500 : 4;
      push_budget[p] = 100000;
    end
    release_reset();
    repeat (P * 60000) @(posedge clk);
    lo = 1.0e30;
    hi = 0.0;
    for (int p = 0; p < P; p++) begin
      norm[p] = real'(frames_served[p]) * real'(max_weight) / real'(weight[p]);
      if (norm[p] < lo) lo = norm[p];
      if (norm[p] > hi) hi = norm[p];
      $display("   partition %0d frames %0d steps %0d", p, frames_served[p], grants[p]);
    end
    lag = 2.0 * (2.0 * real'(cmax) + 3.0);
    $display("   service from %0.1f to %0.1f frames, allowed lag %0.1f", lo, hi, lag);
    check(lo > 2.0 * lag, "enough frames for a share check");
    check(hi - lo <= lag, "shares follow the weights with long steps");
    for (int p = 0; p < P; p++) push_budget[p] = 0;
    run_until_done(400000);
  endtask

  // Random weights, step costs, readiness, queue gaps and ring sizes, with
  // multi-step commands, checked by the model on every grant.
  task automatic phase_random();
    start_phase("random traffic");
    multi_step = 1;
    max_weight = 8'd255;
    cmax = 6;
    ready_percent = 40;
    for (int p = 0; p < P; p++) begin
      weight[p] = 8'(1 + $urandom % 255);
      max_frames[p] = 1 + $urandom % 6;
      push_budget[p] = 150 + $urandom % 100;
      push_gap[p] = $urandom % 40;
      ring_cap[p] = 2 + $urandom % 4;
    end
    release_reset();
    run_until_done(400000);
    for (int p = 0; p < P; p++) begin
      check(completed[p] == total_pushed(p), $sformatf(
            "partition %0d completed %0d of %0d", p, completed[p], total_pushed(p)));
    end
  endtask

  // A partition alone, weight 1 against a largest weight of 100, with steps of
  // five frames, must see its next grant a few cycles after each step.
  task automatic phase_idle_engine();
    start_phase("idle engine fast-forward");
    max_weight = 8'd100;
    weight[0] = 8'd1;
    fixed_frames = 5;
    frame_cycles = FRAME;
    ready_percent = 100;
    cmax = 5;
    push_budget[0] = 40;
    release_reset();
    idle_check = 1;
    run_until_done(20000);
    $display("   worst step end to next grant: %0d cycles", idle_worst);
    check(grants[0] == 40, "every command of the lone partition granted");
    check(idle_worst <= IDLE_LIMIT, $sformatf("lone partition waited %0d cycles", idle_worst));
  endtask

  // One partition floods at ten times its share, another sends single
  // commands within its own share: its debt from one command is repaid
  // before the next arrives, so it never waits longer than the stated bound.
  // The share of a step is the time the flooder takes for the rounds that
  // repay its charge, one flooder step for every flood_weight / victim_weight.
  task automatic phase_flood(int unsigned flood_weight, int unsigned victim_weight, bit flooding);
    int unsigned bound;
    int unsigned share;
    start_phase(
        $sformatf(
        "victim weight %0d, flooder weight %0d, flood %0d", victim_weight, flood_weight, flooding));
    max_weight = 8'(flood_weight > victim_weight ? flood_weight : victim_weight);
    weight[0] = 8'(flood_weight);
    weight[1] = 8'(victim_weight);
    fixed_frames = 4;
    frame_cycles = FRAME;
    cmax = 4;
    ready_percent = 100;
    push_budget[0] = flooding ? 100000 : 0;
    share = (ceil_ratio(flood_weight, victim_weight) + 3) * (cmax * FRAME + OVERHEAD);
    push_budget[1] = 60;
    push_gap[1] = share > 400 ? share : 400;
    release_reset();
    run_until_victim();
    // at most two steps of the flooder, each with its scheduling overhead
    bound = 2 * (cmax * FRAME + OVERHEAD) + OVERHEAD;
    $display("   victim worst wait %0d cycles, bound %0d", worst_wait_cycles[1], bound);
    check(worst_wait_cycles[1] <= bound, "victim within the bound under a flood");
    push_budget[0] = 0;
    run_until_done(100000);
  endtask

  task automatic run_until_victim();
    int unsigned n;
    n = 0;
    while ((push_budget[1] != 0 || q_tail[1] != q_head[1] || out_valid[1]) && n < 1000000) begin
      @(posedge clk);
      n++;
    end
    check(n < 1000000, "victim finished");
  endtask

  // DEBT MODEL
  // Under weighted fair sharing a partition's service in rounds (frames
  // times the largest weight over its weight) stays within a lag of every
  // backlogged partition's. The lag is that of the share phase: a deficit
  // lies within one step charge either side, and one more round covers a
  // step in flight.
  function automatic real share_lag(int unsigned wmin);
    return 2.0 * (2.0 * real'(cmax) * real'(max_weight) / real'(wmin) + 3.0);
  endfunction

  function automatic real rounds_served(int p);
    return real'(frames_served[p]) * real'(max_weight) / real'(weight[p]);
  endfunction

  // A partition that posts one command at a time, each a short while after
  // the last has finished, asks for more than its share against a flooder.
  // It is without commands in between but keeps the debt of each step, so it
  // is held to its weight, and it is not starved either.
  task automatic phase_debt(int unsigned flood_weight, int unsigned victim_weight);
    real lag;
    real flood_rounds;
    real victim_rounds;
    start_phase($sformatf("one command at a time at weight %0d against a flooder at %0d",
                          victim_weight, flood_weight));
    max_weight = 8'(flood_weight > victim_weight ? flood_weight : victim_weight);
    for (int p = 2; p < P; p++) weight[p] = max_weight;
    weight[0] = 8'(flood_weight);
    weight[1] = 8'(victim_weight);
    fixed_frames = 4;
    frame_cycles = FRAME;
    cmax = 4;
    ready_percent = 100;
    push_budget[0] = 100000;
    push_budget[1] = 100000;
    push_gap[1] = 30;
    one_at_a_time[1] = 1'b1;
    release_reset();
    repeat (60000) @(posedge clk);
    lag = share_lag(flood_weight < victim_weight ? flood_weight : victim_weight);
    flood_rounds = rounds_served(0);
    victim_rounds = rounds_served(1);
    $display("   flooder %0d frames in %0d steps, single commands %0d frames in %0d steps",
             frames_served[0], grants[0], frames_served[1], grants[1]);
    $display("   service %0.1f and %0.1f rounds, allowed lag %0.1f", flood_rounds, victim_rounds,
             lag);
    check(flood_rounds > 4.0 * lag, "enough rounds for a share check");
    check(victim_rounds <= flood_rounds + lag, "single commands held to their weight");
    check(victim_rounds >= flood_rounds - lag - real'(push_gap[1] * grants[1]) / real'(cmax * FRAME)
          * real'(max_weight) / real'(victim_weight), "single commands keep their share");
    for (int p = 0; p < P; p++) push_budget[p] = 0;
    run_until_done(100000);
  endtask

  // Two partitions run six-step commands, as two walks would, and then a
  // third sends single commands now and then.
  task automatic phase_walk_pair();
    start_phase("two walking partitions");
    multi_step = 2;
    fixed_frames = 4;
    frame_cycles = FRAME;
    cmax = 4;
    ready_percent = 100;
    push_budget[0] = 30;
    push_budget[1] = 30;
    release_reset();
    pair_check = 1;
    repeat (3000) @(posedge clk);
    pair_check = 0;
    push_budget[2] = 6;
    push_gap[2] = 1000;
    run_until_done(100000);
    $display("   steps of the pair: %0d with the flag clear, %0d with it set", pair_steps[0],
             pair_steps[1]);
    check(pair_steps[0] > 20 && pair_steps[1] > 20, "pair steps seen with the flag set and clear");
  endtask

  // A partition whose host stops reading completions stops alone and
  // resumes, with nothing lost, when its host reads again.
  task automatic phase_ring_full();
    int unsigned stalled_grants;
    int unsigned other_grants;
    start_phase("completion ring full");
    multi_step = 1;
    for (int p = 0; p < P; p++) begin
      push_budget[p] = 100000;
      ring_cap[p] = 4;
    end
    drain_on[2] = 1'b0;
    release_reset();
    // about twelve cycles per step, shared by the partitions that run
    repeat (3000) @(posedge clk);
    stalled_grants = grants[2];
    other_grants   = grants[3];
    check(ring_used[2] + started[2] == ring_cap[2], "stalled ring holds every place");
    repeat (3000) @(posedge clk);
    $display("   stalled partition grants %0d then %0d, another %0d then %0d", stalled_grants,
             grants[2], other_grants, grants[3]);
    check(grants[2] - stalled_grants <= 3, "stalled partition gets no new command");
    check(grants[3] - other_grants > 125 / (P - 1), "other partitions continue");
    drain_on[2] = 1'b1;
    stalled_grants = grants[2];
    repeat (3000) @(posedge clk);
    check(grants[2] - stalled_grants > 125 / P, "stalled partition resumes");
    for (int p = 0; p < P; p++) push_budget[p] = 0;
    run_until_done(100000);
    for (int p = 0; p < P; p++) begin
      check(completed[p] == total_pushed(p), $sformatf(
            "partition %0d completed %0d of %0d", p, completed[p], total_pushed(p)));
    end
  endtask

  // Weights outside the usual range: a weight of 0, taken as 1, and weights
  // above the largest weight register. Every partition keeps being served
  // within the grant bound and nothing is lost.
  task automatic phase_weight_limits();
    start_phase("weight 0 and weights above the largest weight");
    multi_step = 1;
    max_weight = 8'd1;
    cmax = 4;
    for (int p = 0; p < P; p++) begin
      weight[p] = (p == 0) ? 8'd0 : (p % 2 == 1) ? 8'd255 : 8'd200;
      push_budget[p] = 100000;
    end
    release_reset();
    repeat (40000) @(posedge clk);
    for (int p = 0; p < P; p++) begin
      $display("   partition %0d weight %0d steps %0d worst wait %0d steps", p, weight[p], grants[p],
               worst_wait_steps[p]);
      check(grants[p] > 100, $sformatf("partition %0d of weight %0d served", p, weight[p]));
      push_budget[p] = 0;
    end
    run_until_done(100000);
    for (int p = 0; p < P; p++) begin
      check(completed[p] == total_pushed(p), $sformatf(
            "partition %0d completed %0d of %0d", p, completed[p], total_pushed(p)));
    end
  endtask

  // A partition of weight 1 alone, charged eight frames at a largest weight
  // of 255, needs over 2,000 rounds of credit after each step, which the
  // fast-forward gives at once while the idle partitions weigh 255.
  task automatic phase_credit_limit();
    start_phase("fast-forward past the deficit limit");
    max_weight = 8'd255;
    fixed_frames = 8;
    ready_percent = 100;
    cmax = 8;
    for (int p = 0; p < P; p++) weight[p] = 8'd255;
    weight[0] = 8'd1;
    push_budget[0] = 30;
    release_reset();
    run_until_done(40000);
    check(grants[0] == 30, $sformatf("lone partition granted %0d of 30 commands", grants[0]));
    check(completed[0] == total_pushed(0), $sformatf(
          "lone partition completed %0d of %0d", completed[0], total_pushed(0)));
  endtask

  initial begin
    start_phase("reset");
    phase_idle_engine();
    phase_flood(16, 16, 0);
    phase_flood(16, 16, 1);
    phase_flood(160, 16, 1);
    phase_flood(255, 1, 1);
    phase_flood(1, 255, 1);
    phase_flood(16, 1, 1);
    phase_debt(16, 1);
    phase_debt(4, 1);
    phase_debt(255, 8);
    phase_ring_full();
    phase_walk_pair();
    phase_random();
    phase_shares();
    phase_long_steps();
    // The proof's checker states weights of 1 to the largest weight as an
    // input rule, which this phase breaks on purpose, so its twin skips it.
`ifndef TB_SCHED_CHECK
    phase_weight_limits();
`endif
    phase_credit_limit();
    $display("others waiting flag compared in %0d cycles set and %0d clear, %0d wrong",
             others_seen[1], others_seen[0], others_wrong);
    check(others_wrong == 0, "others waiting flag follows the model");
    check(others_seen[1] > 1000 && others_seen[0] > 1000,
          "others waiting flag seen both set and clear");
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_sched failed");
    end
    $finish;
  end

endmodule
