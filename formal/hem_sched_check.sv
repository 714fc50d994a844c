// Grant rules, grant bound and idle gap of the update scheduler, with invariants for induction.
module hem_sched_check
  import hem_pkg::*;
#(
    parameter hem_cfg_t CFG = HEM_CFG_PROOF,
    parameter bit CHECK_RULES = 1'b1,  // input and grant rules
    parameter bit CHECK_BOUND = 1'b1,  // grant bound
    parameter int unsigned GAP_LIMIT = 0,  // cycles from a free engine to the next grant, 0 when unchecked
    parameter int unsigned WAIT_W = 17,  // grant and credit counts of a waiting partition
    localparam int unsigned P = CFG.partitions,
    localparam int unsigned IDX_W = (P > 1) ? $clog2(P) : 1,
    localparam int unsigned DEFICIT_W = CFG.frames_w + CFG.weight_w + 2
) (
    input logic                                      clk,
    input logic                                      rst_n,
    input logic       [       P-1:0]                 queue_valid_i,
    input logic       [       P-1:0]                 queue_pop_o,
    input logic       [       P-1:0][  WEIGHT_W-1:0] weight_i,
    input logic       [WEIGHT_W-1:0]                 max_weight_i,
    input logic       [       P-1:0][RING_IDX_W-1:0] cpl_free_i,
    input logic                                      cpl_valid_i,
    input logic       [  PART_W-1:0]                 cpl_partition_i,
    input logic                                      grant_valid_o,
    input logic                                      grant_ready_i,
    // Only the partition, frames and finish flag of a step are checked.
    // verilator lint_off UNUSEDSIGNAL
    input hem_grant_t                                grant_o,
    input logic                                      step_valid_i,
    input hem_step_t                                 step_i,
    // verilator lint_on UNUSEDSIGNAL
    // scheduler state, for the invariants that make the proofs inductive
    input logic       [         1:0]                 dut_state_i,
    input logic       [       P-1:0]                 dut_active_i,
    input logic       [       P-1:0]                 dut_susp_i,
    input logic       [       P-1:0][RING_IDX_W-1:0] dut_started_i,
    input logic                                      dut_cpl_valid_i,
    input logic       [   IDX_W-1:0]                 dut_cpl_partition_i,
    input logic       [       P-1:0][ DEFICIT_W-1:0] dut_deficit_i,
    input logic       [       P-1:0]                 dut_elig_i,
    input logic       [       P-1:0]                 dut_round_i,
    input logic                                      dut_round_start_i,
    input logic       [   IDX_W-1:0]                 dut_pick_i,
    input logic                                      dut_charge_frames_valid_i,
    input logic       [   IDX_W-1:0]                 dut_charge_frames_partition_i,
    input logic       [CFG.frames_w-1:0]             dut_charge_frames_i,
    input logic                                      dut_charge_amount_valid_i,
    input logic       [   IDX_W-1:0]                 dut_charge_amount_partition_i,
    input logic       [DEFICIT_W-3:0]                dut_charge_amount_i
);

  localparam int unsigned CHARGE_W = CFG.frames_w + CFG.weight_w;

  typedef logic [IDX_W-1:0] idx_t;
  typedef logic [WAIT_W-1:0] count_t;
  typedef logic [RING_IDX_W-1:0] places_t;

  // GRANT AND COMMAND STATE
  logic handshake;
  logic first_grant;
  idx_t grant_idx;
  idx_t step_idx;
  logic outstanding_q;  // grant taken, step not yet returned
  idx_t outstanding_idx_q;
  logic [P-1:0] active_q;  // popped and not finished
  logic [P-1:0] susp_q;  // step returned unfinished
  places_t [P-1:0] started_q;  // first granted and not completed
  count_t [P-1:0] done_q;  // finished and not completed
  logic [P-1:0] queue_valid_q;
  logic [P-1:0] queue_pop_q;
  logic first_grant_q;
  idx_t grant_idx_q;

  assign handshake   = grant_valid_o && grant_ready_i;
  assign first_grant = handshake && !grant_o.ctx.valid;
  assign grant_idx   = idx_t'(grant_o.partition);
  assign step_idx    = idx_t'(step_i.partition);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q     <= 1'b0;
      outstanding_idx_q <= '0;
      active_q          <= '0;
      susp_q            <= '0;
      started_q         <= '0;
      done_q            <= '0;
      queue_valid_q     <= '0;
      queue_pop_q       <= '0;
      first_grant_q     <= 1'b0;
      grant_idx_q       <= '0;
    end else begin
      queue_valid_q <= queue_valid_i;
      queue_pop_q   <= queue_pop_o;
      first_grant_q <= first_grant;
      grant_idx_q   <= grant_idx;
      if (handshake) begin
        outstanding_q       <= 1'b1;
        outstanding_idx_q   <= grant_idx;
        active_q[grant_idx] <= 1'b1;
        susp_q[grant_idx]   <= 1'b0;
      end else if (step_valid_i) begin
        outstanding_q <= 1'b0;
        if (step_i.finished) begin
          active_q[step_idx] <= 1'b0;
        end else begin
          susp_q[step_idx] <= 1'b1;
        end
      end
      for (int unsigned p = 0; p < P; p++) begin
        logic take;
        logic give;
        logic finish;
        take   = first_grant && grant_idx == idx_t'(p);
        give   = cpl_valid_i && cpl_partition_i == PART_W'(p);
        finish = step_valid_i && step_i.finished && step_idx == idx_t'(p);
        started_q[p] <= started_q[p] + places_t'(take) - places_t'(give);
        done_q[p]    <= done_q[p] + count_t'(finish) - count_t'(give);
      end
    end
  end

  // ELIGIBILITY
  // A partition waits while it has a suspended command, or a queued command
  // with no command of its own running and a completion place beyond those
  // its started commands hold.
  logic [P-1:0] pending;

  always_comb begin
    for (int unsigned p = 0; p < P; p++) begin
      pending[p] = susp_q[p] || (queue_valid_i[p] && !active_q[p] && cpl_free_i[p] > started_q[p]);
    end
  end

  // CHARGE LIMIT
  // The largest step charge seen so far, in frames times the largest weight.
  logic [FRAMES_W-1:0] frames_max_q;
  logic [P-1:0][WEIGHT_W-1:0] weight_q;
  logic [WEIGHT_W-1:0] max_weight_q;
  logic weight_change;
  logic [CHARGE_W-1:0] charge_max;

  assign weight_change = weight_i != weight_q || max_weight_i != max_weight_q;
  assign charge_max = CHARGE_W'(frames_max_q) * CHARGE_W'(max_weight_i);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frames_max_q <= FRAMES_W'(1);
      weight_q     <= '0;
      max_weight_q <= '0;
    end else begin
      weight_q     <= weight_i;
      max_weight_q <= max_weight_i;
      if (step_valid_i && step_i.frames > frames_max_q) begin
        frames_max_q <= step_i.frames;
      end
    end
  end

  // WAIT PER PARTITION
  // Counts the grants to other partitions while p waits. The scheduler
  // picks p within R = ceil(C * M / w_p) round starts, and every round gives
  // each other partition at most one step, the round in progress included.
  // So the others get at most (P - 1) * (R + 1) grants, which is checked as
  // (g - 2) * w_p < C * M for g = ceil(others / (P - 1)) above one.
  logic [P-1:0] bound_ok;
  logic [P-1:0] waiting;
  count_t [P-1:0] groups;
  count_t [P-1:0] credits;

  for (genvar p = 0; p < P; p++) begin : g_wait
    count_t groups_q;  // ceil(others / (P - 1))
    count_t within_q;  // others counted in the current group
    count_t credits_q;  // round starts that credited p
    logic waiting_q;
    logic [WAIT_W+WEIGHT_W-1:0] product;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        groups_q  <= '0;
        within_q  <= '0;
        credits_q <= '0;
        waiting_q <= 1'b0;
      end else if (!pending[p] || (handshake && grant_idx == idx_t'(p)) || weight_change) begin
        groups_q  <= '0;
        within_q  <= '0;
        credits_q <= '0;
        waiting_q <= 1'b0;
      end else begin
        waiting_q <= 1'b1;
        if (dut_round_start_i && dut_elig_i[p] && credits_q != '1) begin
          credits_q <= credits_q + 1'b1;
        end
        if (handshake) begin
          if (within_q == '0 || within_q == count_t'(P - 1)) begin
            groups_q <= groups_q + 1'b1;
            within_q <= count_t'(1);
          end else begin
            within_q <= within_q + 1'b1;
          end
        end
      end
    end

    assign waiting[p] = waiting_q;
    assign groups[p]  = groups_q;
    assign credits[p] = credits_q;
    assign product = (WAIT_W + WEIGHT_W)'(groups_q - count_t'(2)) * (WAIT_W + WEIGHT_W)'(weight_i[p]);
    assign bound_ok[p] = groups_q <= count_t'(1) || product < (WAIT_W + WEIGHT_W)'(charge_max);
  end

  // ENGINE IDLE GAP
  // Cycles with a partition waiting, no grant offered and no step running.
  // The limit is one frame, which the round length of the grant bound allows
  // for every step as the least weight.
  count_t gap_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_q <= '0;
    end else if (pending == '0 || grant_valid_o || outstanding_q || weight_change) begin
      gap_q <= '0;
    end else if (gap_q != '1) begin
      gap_q <= gap_q + 1'b1;
    end
  end

  // INPUT RULES
  logic rule_step;
  logic rule_cpl;
  logic rule_queue;
  logic rule_weight;

  always_comb begin
    rule_step = !step_valid_i
        || (outstanding_q && step_idx == outstanding_idx_q && step_i.frames != '0);
    rule_cpl = !cpl_valid_i || (int'(cpl_partition_i) < P && done_q[idx_t'(cpl_partition_i)] != '0);
    rule_queue = 1'b1;
    rule_weight = max_weight_i != '0;
    for (int unsigned p = 0; p < P; p++) begin
      if (queue_valid_q[p] && !queue_pop_q[p] && !queue_valid_i[p]) begin
        rule_queue = 1'b0;
      end
      if (weight_i[p] == '0 || weight_i[p] > max_weight_i) begin
        rule_weight = 1'b0;
      end
    end
  end

  // SCHEDULER STATE
  // The scheduler's own view of grants and commands matches the one kept
  // here, and its deficits stay in their range. Its started count lags by
  // the completion registered in the last cycle.
  localparam logic [1:0] DUT_S_LOAD = 2'd1;  // state codes of the scheduler
  localparam logic [1:0] DUT_S_GRANT = 2'd2;
  localparam logic [1:0] DUT_S_STEP = 2'd3;
  localparam int DEFICIT_LOW = -(2 ** (DEFICIT_W - 2));
  localparam int DEFICIT_HIGH = 2 ** (DEFICIT_W - 2) - 1;

  logic state_ok;

  always_comb begin
    state_ok = (dut_state_i == DUT_S_STEP) == outstanding_q && dut_active_i == active_q
        && dut_susp_i == susp_q && (susp_q & ~active_q) == '0;
    for (int unsigned p = 0; p < P; p++) begin
      logic lag;
      lag = dut_cpl_valid_i && dut_cpl_partition_i == idx_t'(p);
      if (dut_started_i[p] != started_q[p] + places_t'(lag)) begin
        state_ok = 1'b0;
      end
      if (int'($signed(dut_deficit_i[p])) < DEFICIT_LOW
          || int'($signed(dut_deficit_i[p])) > DEFICIT_HIGH) begin
        state_ok = 1'b0;
      end
    end
  end

  // DEBT
  // A partition that is not eligible keeps its debt, gets no credit above
  // zero, and at every round start is repaid one weight at least, up to zero.
  logic [P-1:0][DEFICIT_W-1:0] deficit_last_q;
  logic [P-1:0] elig_last_q;
  logic round_start_last_q;
  logic last_valid_q;
  logic debt_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deficit_last_q     <= '0;
      elig_last_q        <= '0;
      round_start_last_q <= 1'b0;
      last_valid_q       <= 1'b0;
    end else begin
      deficit_last_q     <= dut_deficit_i;
      elig_last_q        <= dut_elig_i;
      round_start_last_q <= dut_round_start_i;
      last_valid_q       <= 1'b1;
    end
  end

  always_comb begin
    debt_ok = 1'b1;
    for (int unsigned p = 0; p < P; p++) begin
      int last;
      int now;
      int repaid;
      last = int'($signed(deficit_last_q[p]));
      now = int'($signed(dut_deficit_i[p]));
      repaid = (last + int'(weight_i[p]) > 0) ? 0 : last + int'(weight_i[p]);
      if (last_valid_q && !elig_last_q[p] && last <= 0) begin
        if (now > 0 || (last < 0 && now < last)) begin
          debt_ok = 1'b0;
        end
        if (round_start_last_q && last < 0 && now < repaid) begin
          debt_ok = 1'b0;
        end
      end
    end
  end

  // CREDIT INVARIANTS
  // Every deficit stays above minus the largest charge, because a step is
  // granted only on a positive deficit and charged at most that much. A
  // partition in the round, picked, holding the engine or with its charge
  // on the way has a positive deficit.
  logic credit_ok;

  always_comb begin
    credit_ok = frames_max_q != '0
        && !(dut_charge_frames_valid_i && dut_charge_frames_i > frames_max_q)
        && !(dut_charge_amount_valid_i && CHARGE_W'(dut_charge_amount_i) > charge_max);
    for (int unsigned p = 0; p < P; p++) begin
      logic held;
      held = dut_round_i[p]
          || (dut_state_i == DUT_S_LOAD && dut_pick_i == idx_t'(p))
          || ((dut_state_i == DUT_S_GRANT || dut_state_i == DUT_S_STEP) && grant_idx == idx_t'(p))
          || (dut_charge_frames_valid_i && dut_charge_frames_partition_i == idx_t'(p))
          || (dut_charge_amount_valid_i && dut_charge_amount_partition_i == idx_t'(p));
      if (int'($signed(dut_deficit_i[p])) <= -int'(charge_max)) begin
        credit_ok = 1'b0;
      end
      if (held && $signed(dut_deficit_i[p]) <= 0) begin
        credit_ok = 1'b0;
      end
      if (dut_round_i[p] && !dut_susp_i[p] && !(queue_valid_q[p] && !queue_pop_q[p])) begin
        credit_ok = 1'b0;
      end
    end
  end

  // WAIT INVARIANTS
  // With two partitions, while p waits the other is granted at most once
  // more than the round starts that credited p, each credit raises the
  // deficit by a weight at least, and a credited p with a positive deficit
  // is in the round or picked, so it is credited no further.
  logic wait_ok;

  always_comb begin
    wait_ok = 1'b1;
    if (P == 2) begin
      for (int unsigned p = 0; p < P; p++) begin
        int credit_count;
        int group_count;
        int weight;
        int deficit;
        logic own_pick;
        logic other_queued;
        credit_count = int'(credits[p]);
        group_count = int'(groups[p]);
        weight = int'(weight_i[p]);
        deficit = int'($signed(dut_deficit_i[p]));
        own_pick = (dut_state_i == DUT_S_LOAD && dut_pick_i == idx_t'(p))
            || (dut_state_i == DUT_S_GRANT && grant_idx == idx_t'(p));
        other_queued = (dut_round_i & ~(P'(1) << p)) != '0
            || (dut_state_i == DUT_S_LOAD && dut_pick_i != idx_t'(p))
            || (dut_state_i == DUT_S_GRANT && grant_idx != idx_t'(p));
        if (waiting[p]) begin
          if (!dut_elig_i[p] || group_count > credit_count + 1
              || deficit + int'(charge_max) <= credit_count * weight) begin
            wait_ok = 1'b0;
          end
          if (group_count == credit_count + 1 && other_queued) begin
            wait_ok = 1'b0;
          end
          if (credit_count >= 1 && deficit > 0 && !dut_round_i[p] && !own_pick) begin
            wait_ok = 1'b0;
          end
          if (credit_count >= 1 && (credit_count - 1) * weight >= int'(charge_max)) begin
            wait_ok = 1'b0;
          end
        end
      end
    end
  end

  // ASSERTIONS
  // Each property is one clocked expression, so the formal tools read it too.
  assert property (@(posedge clk) !rst_n || state_ok)
  else $error("hem_sched_check: scheduler state differs from the grants and steps seen");

  assert property (@(posedge clk) !rst_n || credit_ok)
  else $error("hem_sched_check: deficit outside the range its grants and charges allow");

  assert property (@(posedge clk) !rst_n || wait_ok)
  else $error("hem_sched_check: waiting partition's credit does not match the grants of others");

  assert property (@(posedge clk) !rst_n || debt_ok)
  else $error("hem_sched_check: debt of a partition that is not eligible lost or not repaid");

  if (CHECK_RULES) begin : g_rules
    assert property (@(posedge clk) !rst_n || rule_step)
    else $error("hem_sched_check: step without an outstanding grant of its partition");

    assert property (@(posedge clk) !rst_n || rule_cpl)
    else
      $error(
          "hem_sched_check: completion of partition %0d with no finished command", cpl_partition_i
      );

    assert property (@(posedge clk) !rst_n || rule_queue)
    else $error("hem_sched_check: queued command withdrawn without a pop");

    assert property (@(posedge clk) !rst_n || rule_weight)
    else $error("hem_sched_check: weight outside 1 to the largest weight");

    // One grant outstanding
    assert property (@(posedge clk) !rst_n || !(grant_valid_o && outstanding_q))
    else $error("hem_sched_check: grant while a step is outstanding");

    // Pops only in the cycle after a first grant, and every first grant pops
    assert property (@(posedge clk) !rst_n
        || queue_pop_o == (first_grant_q ? (P)'(1) << grant_idx_q : '0))
    else $error("hem_sched_check: pop %b outside the cycle after a first grant", queue_pop_o);

    assert property (@(posedge clk) !rst_n || !first_grant || !active_q[grant_idx])
    else $error("hem_sched_check: new command of partition %0d while one runs", grant_idx);

    assert property (@(posedge clk) !rst_n || !handshake || grant_o.ctx.valid == susp_q[grant_idx])
    else $error("hem_sched_check: resume of partition %0d does not match its context", grant_idx);
  end

  if (CHECK_BOUND) begin : g_bound
    assert property (@(posedge clk) !rst_n || bound_ok == '1)
    else $error("hem_sched_check: partition waited past its grant bound (%b)", bound_ok);
  end

  if (GAP_LIMIT != 0) begin : g_gap
    assert property (@(posedge clk) !rst_n || gap_q <= count_t'(GAP_LIMIT))
    else $error("hem_sched_check: engine left idle for %0d cycles with a partition waiting", gap_q);
  end

endmodule
