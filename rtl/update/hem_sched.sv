// Deficit round robin over partitions for the reserved write slot.
module hem_sched
  import hem_pkg::*;
#(
    parameter hem_cfg_t CFG = HEM_CFG_FULL,
    localparam int unsigned P = CFG.partitions
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic         [       P-1:0]                 queue_valid_i,
    input  hem_cmd_t     [       P-1:0]                 queue_head_i,
    output logic         [       P-1:0]                 queue_pop_o,
    input  logic         [       P-1:0][  WEIGHT_W-1:0] weight_i,
    input  logic         [WEIGHT_W-1:0]                 max_weight_i,
    input  logic         [       P-1:0][RING_IDX_W-1:0] cpl_free_i,
    input  logic                                        cpl_valid_i,
    input  logic         [  PART_W-1:0]                 cpl_partition_i,
    output logic                                        grant_valid_o,
    input  logic                                        grant_ready_i,
    output hem_grant_t                                  grant_o,
    input  logic                                        step_valid_i,
    input  hem_step_t                                   step_i,
    output logic                                        others_wait_o,
    output hem_vrf_use_t [       P-1:0]                 suspended_vrf_o
);

  // WIDTHS AND BOUNDS
  // Weights are held in CFG.weight_w bits and step frames in CFG.frames_w
  // bits, and wider inputs saturate. Deficits stay within [DEFICIT_MIN,
  // DEFICIT_MAX]. A grant needs a positive deficit and a step is charged at
  // most FRAMES_MAX * WEIGHT_MAX, so a deficit never drops below minus that
  // charge. A fast-forward of 2^k rounds stays below twice the rounds that
  // the neediest eligible partition lacked, which keeps every advanced
  // deficit below 2^CHARGE_W. Both limits also saturate, so a largest weight
  // set below a weight cannot wrap them.
  localparam int unsigned IDX_W = (P > 1) ? $clog2(P) : 1;
  localparam int unsigned WEIGHT_BITS = CFG.weight_w;
  localparam int unsigned FRAME_BITS = CFG.frames_w;
  localparam int unsigned WEIGHT_MAX = 2 ** WEIGHT_BITS - 1;
  localparam int unsigned FRAMES_MAX = 2 ** FRAME_BITS - 1;
  localparam int unsigned CHARGE_W = FRAME_BITS + WEIGHT_BITS;
  localparam int unsigned DEFICIT_W = CHARGE_W + 2;
  localparam int unsigned NEED_W = CHARGE_W + 1;
  localparam int unsigned MSB_W = $clog2(NEED_W);
  localparam int unsigned SHIFT_W = $clog2(NEED_W + 1);
  localparam int unsigned SUM_W = WEIGHT_BITS + NEED_W + 2;
  localparam int unsigned FAST_FORWARD_STAGES = 4;  // settle cycles before a fast-forward
  localparam int unsigned SETTLE_W = $clog2(FAST_FORWARD_STAGES + 1);

  typedef logic signed [DEFICIT_W-1:0] deficit_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic [IDX_W-1:0] idx_t;
  typedef logic [WEIGHT_BITS-1:0] weight_t;
  typedef logic [FRAME_BITS-1:0] frames_t;
  typedef logic [NEED_W-1:0] need_t;
  typedef logic [SHIFT_W-1:0] shift_t;
  typedef logic [RING_IDX_W-1:0] places_t;

  localparam deficit_t DEFICIT_MIN = deficit_t'(-(2 ** CHARGE_W));
  localparam deficit_t DEFICIT_MAX = deficit_t'(2 ** CHARGE_W - 1);

  typedef struct packed {
    hem_cmd_t cmd;
    hem_ctx_t ctx;
  } context_t;

  localparam int unsigned CONTEXT_W = $bits(context_t);

  typedef enum logic [1:0] {
    S_PICK  = 2'd0,
    S_LOAD  = 2'd1,
    S_GRANT = 2'd2,
    S_STEP  = 2'd3
  } state_e;

  // HELPERS
  // Credit of 2^shift rounds.
  function automatic deficit_t credit(deficit_t deficit, weight_t weight, shift_t rounds_log2);
    sum_t sum;
    sum = sum_t'(deficit) + (sum_t'(weight) << rounds_log2);
    if (sum > sum_t'(DEFICIT_MAX)) begin
      return DEFICIT_MAX;
    end
    return deficit_t'(sum);
  endfunction

  function automatic deficit_t charge(deficit_t deficit, logic [CHARGE_W-1:0] amount);
    sum_t sum;
    sum = sum_t'(deficit) - sum_t'(amount);
    if (sum < sum_t'(DEFICIT_MIN)) begin
      return DEFICIT_MIN;
    end
    return deficit_t'(sum);
  endfunction

  function automatic logic [MSB_W-1:0] msb_need(need_t value);
    logic [MSB_W-1:0] index;
    index = '0;
    for (int unsigned i = 0; i < NEED_W; i++) begin
      if (value[i]) begin
        index = MSB_W'(i);
      end
    end
    return index;
  endfunction

  function automatic logic [MSB_W-1:0] msb_weight(weight_t value);
    logic [MSB_W-1:0] index;
    index = '0;
    for (int unsigned i = 0; i < WEIGHT_BITS; i++) begin
      if (value[i]) begin
        index = MSB_W'(i);
      end
    end
    return index;
  endfunction

  // First member of the set at or after start, wrapping round.
  function automatic idx_t rotate_first(logic [P-1:0] set, idx_t start);
    idx_t first_any;
    idx_t first_upper;
    logic found_any;
    logic found_upper;
    first_any   = '0;
    first_upper = '0;
    found_any   = 1'b0;
    found_upper = 1'b0;
    for (int unsigned i = 0; i < P; i++) begin
      if (set[i] && !found_any) begin
        first_any = idx_t'(i);
        found_any = 1'b1;
      end
      if (set[i] && idx_t'(i) >= start && !found_upper) begin
        first_upper = idx_t'(i);
        found_upper = 1'b1;
      end
    end
    return found_upper ? first_upper : first_any;
  endfunction

  // HELD WIDTHS
  // Inputs wider than the held widths saturate.
  weight_t [P-1:0] weight_held;
  weight_t max_weight_held;
  frames_t step_frames_held;

  if (WEIGHT_BITS < WEIGHT_W) begin : g_weight_narrow
    always_comb begin
      for (int unsigned p = 0; p < P; p++) begin
        weight_held[p] = (weight_i[p][WEIGHT_W-1:WEIGHT_BITS] != '0) ? weight_t'(WEIGHT_MAX)
            : weight_i[p][WEIGHT_BITS-1:0];
      end
      max_weight_held = (max_weight_i[WEIGHT_W-1:WEIGHT_BITS] != '0) ? weight_t'(WEIGHT_MAX)
          : max_weight_i[WEIGHT_BITS-1:0];
    end
  end else begin : g_weight_full
    assign weight_held = weight_i;
    assign max_weight_held = max_weight_i;
  end

  if (FRAME_BITS < FRAMES_W) begin : g_frames_narrow
    assign step_frames_held = (step_i.frames[FRAMES_W-1:FRAME_BITS] != '0) ? frames_t'(FRAMES_MAX)
        : step_i.frames[FRAME_BITS-1:0];
  end else begin : g_frames_full
    assign step_frames_held = step_i.frames;
  end

  // REGISTERED INPUTS
  weight_t [P-1:0] weight_q;
  weight_t max_weight_q;
  logic weight_change;
  logic cpl_valid_q;
  idx_t cpl_partition_q;

  weight_t [P-1:0] weight_in;

  // A weight of 0 is taken as 1.
  always_comb begin
    for (int unsigned p = 0; p < P; p++) begin
      weight_in[p] = (weight_held[p] == '0) ? weight_t'(1) : weight_held[p];
    end
  end

  assign weight_change = weight_q != weight_in;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      weight_q        <= '0;
      max_weight_q    <= '0;
      cpl_valid_q     <= 1'b0;
      cpl_partition_q <= '0;
    end else begin
      weight_q        <= weight_in;
      max_weight_q    <= max_weight_held;
      cpl_valid_q     <= cpl_valid_i;
      cpl_partition_q <= idx_t'(cpl_partition_i);
    end
  end

  // CONTROL STATE
  state_e state_q;
  idx_t pick_q;
  idx_t rr_q;
  logic [P-1:0] round_q;
  logic [P-1:0] active_q;  // command left the queue and not finished
  logic [P-1:0] susp_q;  // context waiting for its next step
  logic [P-1:0][VRF_W-1:0] vrf_q;
  places_t [P-1:0] started_q;  // started and not completed
  logic [P-1:0] elig_q;
  deficit_t [P-1:0] deficit_q;
  logic [SETTLE_W-1:0] settle_q;
  hem_grant_t grant_q;
  idx_t grant_idx;

  logic charge_frames_valid_q;
  idx_t charge_frames_partition_q;
  frames_t charge_frames_q;
  logic charge_amount_valid_q;
  idx_t charge_amount_partition_q;
  logic [CHARGE_W-1:0] charge_amount_q;

  assign grant_idx = idx_t'(grant_q.partition);

  // ELIGIBILITY
  // A queued command needs a completion place beyond those held by started
  // commands. A suspended command already holds its place. The ring's count
  // drops in the cycle after a completion is taken, one cycle before the
  // started count, so the registered completion is added back to avoid a
  // one-cycle drop of eligibility that would cost a fast-forward.
  logic [P-1:0] elig_d;
  logic [P-1:0] idle;
  logic [P-1:0] charge_pending;

  always_comb begin
    for (int unsigned p = 0; p < P; p++) begin
      logic [RING_IDX_W:0] places;
      places = {1'b0, cpl_free_i[p]}
          + (RING_IDX_W + 1)'(cpl_valid_q && cpl_partition_q == idx_t'(p));
      elig_d[p] = susp_q[p] || (queue_valid_i[p] && !active_q[p] && places > {1'b0, started_q[p]});
      charge_pending[p] = (charge_frames_valid_q && charge_frames_partition_q == idx_t'(p))
          || (charge_amount_valid_q && charge_amount_partition_q == idx_t'(p));
      idle[p] = !queue_valid_i[p] && !active_q[p] && !charge_pending[p];
    end
  end

  // CREDIT PIPELINE
  // Stage 1 holds one round of credit for every partition. Stages 2 to 4
  // find the smallest power-of-two number of rounds that makes an eligible
  // partition positive and hold every deficit advanced by that many rounds.
  deficit_t [P-1:0] one_round_q;
  logic [P-1:0] one_round_positive_q;
  need_t [P-1:0] need_q;
  logic [P-1:0][MSB_W-1:0] need_msb_q;
  logic [P-1:0][MSB_W-1:0] weight_msb_q;
  shift_t [P-1:0] shift_q;
  shift_t shift_min_q;
  logic shift_min_valid_q;
  deficit_t [P-1:0] advanced_q;
  logic [P-1:0] advanced_positive_q;
  logic advanced_valid_q;

  deficit_t [P-1:0] one_round;
  need_t [P-1:0] need;
  shift_t [P-1:0] shift;
  logic [NEED_W:0] shift_at_most;
  shift_t shift_min;
  logic shift_min_valid;
  deficit_t [P-1:0] advanced;

  always_comb begin
    for (int unsigned p = 0; p < P; p++) begin
      logic signed [MSB_W+1:0] gap;

      // stage 1
      one_round[p] = credit(deficit_q[p], weight_q[p], '0);
      need[p] = (deficit_q[p] > 0) ? '0 : need_t'(deficit_t'(1) - deficit_q[p]);

      // stage 2
      gap = $signed({2'b00, need_msb_q[p]}) - $signed({2'b00, weight_msb_q[p]});
      if (need_q[p] == '0 || gap < 0) begin
        shift[p] = '0;
      end else if ((need_t'(weight_q[p]) << gap[MSB_W:0]) >= need_q[p]) begin
        shift[p] = shift_t'(gap);
      end else begin
        shift[p] = shift_t'(gap) + 1'b1;
      end

      // stage 4
      advanced[p] = credit(deficit_q[p], weight_q[p], shift_min_q);
    end

    // stage 3
    // A thermometer of the smallest shift, so that the partitions are
    // compared with constants side by side rather than in a chain of minima.
    for (int unsigned v = 0; v <= NEED_W; v++) begin
      shift_at_most[v] = 1'b0;
      for (int unsigned p = 0; p < P; p++) begin
        if (elig_q[p] && shift_q[p] <= shift_t'(v)) begin
          shift_at_most[v] = 1'b1;
        end
      end
    end
    shift_min_valid = shift_at_most[NEED_W];
    shift_min = shift_t'(NEED_W);
    for (int unsigned i = 1; i <= NEED_W; i++) begin
      if (shift_at_most[NEED_W-i]) begin
        shift_min = shift_t'(NEED_W - i);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      one_round_q          <= '0;
      one_round_positive_q <= '0;
      need_q               <= '0;
      need_msb_q           <= '0;
      weight_msb_q         <= '0;
      shift_q              <= '0;
      shift_min_q          <= '0;
      shift_min_valid_q    <= 1'b0;
      advanced_q           <= '0;
      advanced_positive_q  <= '0;
      advanced_valid_q     <= 1'b0;
    end else begin
      for (int unsigned p = 0; p < P; p++) begin
        one_round_q[p]          <= one_round[p];
        one_round_positive_q[p] <= one_round[p] > 0;
        need_q[p]               <= need[p];
        need_msb_q[p]           <= msb_need(need[p]);
        weight_msb_q[p]         <= msb_weight(weight_q[p]);
        shift_q[p]              <= shift[p];
        advanced_q[p]           <= advanced[p];
        advanced_positive_q[p]  <= advanced[p] > 0;
      end
      shift_min_q       <= shift_min;
      shift_min_valid_q <= shift_min_valid;
      advanced_valid_q  <= shift_min_valid_q;
    end
  end

  // ROUNDS AND PICK
  // A round credits every eligible partition once and then serves, one step
  // each and in rotating order, those whose deficit became positive. A
  // partition that turns eligible during a round joins the next one.
  //
  // Grant bound: with C the largest step cost in frames and M the largest
  // weight, a partition p that stays eligible is picked within
  // ceil((1 - d_p) / w_p) <= ceil(C * M / w_p) round starts, where d_p is its
  // deficit when it turned eligible. Debt kept from an earlier step is less
  // than one charge, so -d_p < C * M still holds. A round gives every other
  // partition at most one step, so it lasts at most (P - 1) * C engine
  // frames. The bound needs every step charged its real frames, which
  // FRAMES_W holds at every legal scrub period (1,308 frames at most, at a
  // period of 2). Rounds in which no eligible partition would turn positive
  // are skipped by the fast-forward, which costs FAST_FORWARD_STAGES + 1
  // cycles. A fast-forward that would leave no eligible partition positive is
  // held back, because its shift was found for a set that has changed since,
  // and the pipeline gives a fresh shift in the next cycle.
  logic [P-1:0] cand_round;
  logic charge_busy;
  logic start_normal;
  logic start_fast_forward;
  logic round_start;
  logic [P-1:0] new_set;
  logic [P-1:0] pick_set;
  logic pick_fire;
  idx_t pick_idx;

  assign cand_round = round_q & elig_q;
  assign charge_busy = charge_frames_valid_q || charge_amount_valid_q;
  assign start_normal = state_q == S_PICK && cand_round == '0 && !charge_busy
      && settle_q >= SETTLE_W'(1) && (elig_q & one_round_positive_q) != '0;
  assign start_fast_forward = state_q == S_PICK && cand_round == '0 && !charge_busy
      && settle_q >= SETTLE_W'(FAST_FORWARD_STAGES) && (elig_q & one_round_positive_q) == '0
      && advanced_valid_q && (elig_q & advanced_positive_q) != '0;
  assign round_start = start_normal || start_fast_forward;
  assign new_set = start_normal ? (elig_q & one_round_positive_q) : (elig_q & advanced_positive_q);
  assign pick_set = round_start ? new_set : cand_round;
  assign pick_fire = state_q == S_PICK && pick_set != '0;
  assign pick_idx = rotate_first(pick_set, rr_q);

  // CONTEXT MEMORY
  logic ctx_en;
  logic ctx_write;
  context_t ctx_wdata;
  context_t ctx_rdata;
  logic step_fire;

  assign step_fire = state_q == S_STEP && step_valid_i;
  assign ctx_write = step_fire && !step_i.finished;
  assign ctx_en = ctx_write || pick_fire;
  always_comb begin
    ctx_wdata = '{cmd: grant_q.cmd, ctx: step_i.ctx};
    ctx_wdata.ctx.valid = 1'b1;
  end

  hem_ram_sp #(
      .WIDTH(CONTEXT_W),
      .DEPTH(P)
  ) u_ctx_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .en_i   (ctx_en),
      .write_i(ctx_write),
      .addr_i (ctx_write ? grant_idx : pick_idx),
      .wdata_i(ctx_wdata),
      .rdata_o(ctx_rdata)
  );

  // GRANT HANDSHAKE
  logic handshake;
  logic first_grant;
  logic [P-1:0] queue_pop_q;

  assign handshake = state_q == S_GRANT && grant_ready_i;
  assign first_grant = handshake && !grant_q.ctx.valid;
  assign grant_valid_o = state_q == S_GRANT;
  assign grant_o = grant_q;

  // The pop leaves one cycle after the first grant, so that grant_ready_i
  // does not reach the queue. The command is in grant_q by then and its
  // partition is active, so the head seen for that extra cycle is not used.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_pop_q <= '0;
    end else begin
      queue_pop_q <= '0;
      if (first_grant) begin
        queue_pop_q[grant_idx] <= 1'b1;
      end
    end
  end

  assign queue_pop_o = queue_pop_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= S_PICK;
      pick_q  <= '0;
      rr_q    <= '0;
      grant_q <= '0;
    end else begin
      case (state_q)
        S_PICK: begin
          if (pick_fire) begin
            pick_q  <= pick_idx;
            rr_q    <= (pick_idx == idx_t'(P - 1)) ? '0 : pick_idx + 1'b1;
            state_q <= S_LOAD;
          end
        end
        S_LOAD: begin
          grant_q.partition <= PART_W'(pick_q);
          if (susp_q[pick_q]) begin
            grant_q.cmd <= ctx_rdata.cmd;
            grant_q.ctx <= ctx_rdata.ctx;
          end else begin
            grant_q.cmd <= queue_head_i[pick_q];
            grant_q.ctx <= '0;
          end
          state_q <= S_GRANT;
        end
        S_GRANT: begin
          if (grant_ready_i) begin
            state_q <= S_STEP;
          end
        end
        S_STEP: begin
          if (step_valid_i) begin
            state_q <= S_PICK;
          end
        end
        default: state_q <= S_PICK;
      endcase
    end
  end

  // ROUND MEMBERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      round_q <= '0;
    end else begin
      logic [P-1:0] members;
      members = round_start ? new_set : round_q;
      if (pick_fire) begin
        members[pick_idx] = 1'b0;
      end
      round_q <= members;
    end
  end

  // PARTITION STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q  <= '0;
      susp_q    <= '0;
      vrf_q     <= '0;
      started_q <= '0;
      elig_q    <= '0;
    end else begin
      elig_q <= elig_d;
      if (handshake) begin
        active_q[grant_idx] <= 1'b1;
        susp_q[grant_idx]   <= 1'b0;
        vrf_q[grant_idx]    <= grant_q.cmd.vrf;
      end
      if (step_fire) begin
        if (step_i.finished) begin
          active_q[grant_idx] <= 1'b0;
        end else begin
          susp_q[grant_idx] <= 1'b1;
        end
      end
      for (int unsigned p = 0; p < P; p++) begin
        logic take;
        logic give;
        take = first_grant && grant_idx == idx_t'(p);
        give = cpl_valid_q && cpl_partition_q == idx_t'(p);
        if (take && !give) begin
          started_q[p] <= started_q[p] + 1'b1;
        end else if (give && !take) begin
          started_q[p] <= started_q[p] - 1'b1;
        end
      end
    end
  end

  // OTHERS WAITING
  // Set while a step runs and another partition could take the next grant,
  // so that a walk chunk can end at its next node. A partition counts when it
  // is eligible and one more round of credit leaves it positive. One still
  // owing for a step cannot be granted before the holder is charged too, so
  // ending the chunk early would only shorten the holder's turn.
  logic [P-1:0] holder;
  logic [P-1:0] grantable;
  logic         others_wait_q;

  always_comb begin
    holder            = '0;
    holder[grant_idx] = 1'b1;
    for (int unsigned p = 0; p < P; p++) begin
      grantable[p] = elig_q[p] && !charge_pending[p] && one_round[p] > 0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      others_wait_q <= 1'b0;
    end else begin
      others_wait_q <= state_q == S_STEP && (grantable & ~holder) != '0;
    end
  end

  assign others_wait_o = others_wait_q;

  for (genvar p = 0; p < P; p++) begin : g_vrf_use
    assign suspended_vrf_o[p].valid = active_q[p];
    assign suspended_vrf_o[p].vrf   = vrf_q[p];
  end

  // CHARGE
  // The product is registered so that no multiplier sits before the deficit
  // adders.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      charge_frames_valid_q <= 1'b0;
      charge_frames_partition_q <= '0;
      charge_frames_q <= '0;
      charge_amount_valid_q <= 1'b0;
      charge_amount_partition_q <= '0;
      charge_amount_q <= '0;
    end else begin
      charge_frames_valid_q <= step_fire;
      charge_frames_partition_q <= idx_t'(step_i.partition);
      charge_frames_q <= step_frames_held;
      charge_amount_valid_q <= charge_frames_valid_q;
      charge_amount_partition_q <= charge_frames_partition_q;
      charge_amount_q <= charge_frames_q * max_weight_q;
    end
  end

  // DEFICITS
  // A partition that is not eligible keeps its debt, and every round start
  // credits it with as many weights as the round start gives the eligible
  // ones, up to zero. A partition whose queue runs dry loses its positive
  // credit.
  logic deficit_change;
  deficit_t [P-1:0] repaid;

  always_comb begin
    deficit_change = round_start || charge_amount_valid_q || weight_change;
    for (int unsigned p = 0; p < P; p++) begin
      if (idle[p] && deficit_q[p] > 0) begin
        deficit_change = 1'b1;
      end
      if (start_normal) begin
        repaid[p] = one_round_positive_q[p] ? '0 : one_round_q[p];
      end else begin
        repaid[p] = advanced_positive_q[p] ? '0 : advanced_q[p];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deficit_q <= '0;
      settle_q  <= '0;
    end else begin
      for (int unsigned p = 0; p < P; p++) begin
        if (round_start && elig_q[p]) begin
          deficit_q[p] <= start_normal ? one_round_q[p] : advanced_q[p];
        end else if (charge_amount_valid_q && charge_amount_partition_q == idx_t'(p)) begin
          deficit_q[p] <= charge(deficit_q[p], charge_amount_q);
        end else if (round_start && deficit_q[p] < 0) begin
          deficit_q[p] <= repaid[p];
        end else if (idle[p] && deficit_q[p] > 0) begin
          deficit_q[p] <= '0;
        end
      end
      if (deficit_change) begin
        settle_q <= '0;
      end else if (settle_q != SETTLE_W'(FAST_FORWARD_STAGES)) begin
        settle_q <= settle_q + 1'b1;
      end
    end
  end

  // Partition bits above the configured count are only checked below.
  logic unused_partition_bits;
  assign unused_partition_bits = ^cpl_partition_i;

  // ASSERTIONS
  // The lint reads the reset in disable iff as a synchronous use of rst_n.
  // verilator lint_off SYNCASYNCNET
`ifndef SYNTHESIS
  initial begin
    assert (P >= 2 && P <= MAX_PARTITIONS)
    else $error("hem_sched: partitions out of range");
  end

  // One grant at a time, answered by exactly one step.
  assert property (@(posedge clk) disable iff (!rst_n) step_valid_i |-> state_q == S_STEP)
  else $error("hem_sched: step without an outstanding grant");

  assert property (@(posedge clk) disable iff (!rst_n)
      step_valid_i |-> step_i.partition == grant_q.partition)
  else
    $error("hem_sched: step of partition %0d, grant to %0d", step_i.partition, grant_q.partition);

  assert property (@(posedge clk) disable iff (!rst_n)
      grant_valid_o && !grant_ready_i |=> grant_valid_o && $stable(
      grant_o
  ))
  else $error("hem_sched: grant changed or dropped before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n) state_q != S_STEP |=> !others_wait_o)
  else $error("hem_sched: others wait flag outside a step");

  // Pops only in the cycle after the first grant of a command.
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(queue_pop_o))
  else $error("hem_sched: more than one pop");

  assert property (@(posedge clk) disable iff (!rst_n)
      first_grant |-> !susp_q[grant_idx] && !active_q[grant_idx])
  else $error("hem_sched: first grant to partition %0d with a command running", grant_idx);

  assert property (@(posedge clk) disable iff (!rst_n)
      first_grant |=> queue_pop_o == P'(1) << $past(
      grant_idx
  ))
  else $error("hem_sched: first grant without its pop");

  assert property (@(posedge clk) disable iff (!rst_n) !first_grant |=> queue_pop_o == '0)
  else $error("hem_sched: pop outside a first grant");

  // Eligibility at the grant, checked against the inputs. A completion taken
  // in the last cycle has left the ring's count but not yet the started one.
  assert property (@(posedge clk) disable iff (!rst_n)
      first_grant |-> queue_valid_i[grant_idx] && 32'(cpl_free_i[grant_idx])
      + ((cpl_valid_q && cpl_partition_q == grant_idx) ? 32'd1 : 32'd0) > 32'(started_q[grant_idx]))
  else $error("hem_sched: first grant to partition %0d without a command or a place", grant_idx);

  assert property (@(posedge clk) disable iff (!rst_n)
      handshake && grant_q.ctx.valid |-> susp_q[grant_idx])
  else $error("hem_sched: resume of partition %0d without a context", grant_idx);

  assert property (@(posedge clk) disable iff (!rst_n)
      pick_fire && !round_start |-> deficit_q[pick_idx] > 0)
  else $error("hem_sched: pick of partition %0d without credit", pick_idx);

  assert property (@(posedge clk) disable iff (!rst_n) cpl_valid_i |-> int'(cpl_partition_i) < P)
  else $error("hem_sched: completion of partition %0d out of range", cpl_partition_i);

  assert property (@(posedge clk) disable iff (!rst_n) cpl_valid_q |-> started_q[cpl_partition_q] != '0)
  else $error("hem_sched: completion of partition %0d with no started command", cpl_partition_q);

  for (genvar p = 0; p < P; p++) begin : g_assert
    assert property (@(posedge clk) disable iff (!rst_n)
        deficit_q[p] >= DEFICIT_MIN && deficit_q[p] <= DEFICIT_MAX)
    else $error("hem_sched: deficit of partition %0d out of bounds: %0d", p, deficit_q[p]);

    // Debt is repaid up to zero and never turns into credit.
    assert property (@(posedge clk) disable iff (!rst_n)
        round_start && !elig_q[p] && deficit_q[p] < 0 |=> deficit_q[p] <= 0
        && deficit_q[p] >= $past(
        deficit_q[p]
    ))
    else $error("hem_sched: debt of partition %0d repaid past zero", p);

    // Grant bound as a bounded liveness check. While p stays eligible and
    // unpicked, the round starts r it sees satisfy (r - 1) * w_p < need, and
    // other partitions get at most one step per round plus the round in
    // progress when p turned eligible.
    int unsigned wait_rounds;
    int unsigned wait_steps;
    int unsigned join_need;
    logic waiting;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        waiting     <= 1'b0;
        wait_rounds <= 0;
        wait_steps  <= 0;
        join_need   <= 0;
      end else if (!elig_q[p] || (pick_fire && pick_idx == idx_t'(p)) || weight_change) begin
        waiting     <= 1'b0;
        wait_rounds <= 0;
        wait_steps  <= 0;
      end else begin
        if (wait_rounds == 0 && !(waiting && round_start)) begin
          join_need <= (deficit_q[p] > 0) ? 1 : 1 - int'(deficit_q[p]);
        end
        waiting <= 1'b1;
        if (waiting && round_start) begin
          wait_rounds <= wait_rounds + 1;
        end
        if (waiting && pick_fire) begin
          wait_steps <= wait_steps + 1;
        end
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n)
        waiting && weight_q[p] != '0 |->
        longint'(wait_rounds) * longint'(weight_q[p]) < longint'(join_need) + longint'(weight_q[p]))
    else
      $error(
          "hem_sched: partition %0d waited %0d rounds for a need of %0d at weight %0d",
          p,
          wait_rounds,
          join_need,
          weight_q[p]
      );

    assert property (@(posedge clk) disable iff (!rst_n)
        waiting |-> wait_steps <= (P - 1) * (wait_rounds + 1))
    else
      $error(
          "hem_sched: partition %0d saw %0d other steps in %0d rounds", p, wait_steps, wait_rounds
      );
  end
`endif
  // verilator lint_on SYNCASYNCNET

endmodule
