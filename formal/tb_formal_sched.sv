// Proof harness of the update scheduler with a free but legal engine and host.
module tb_formal_sched
  import hem_pkg::*;
#(
    parameter hem_cfg_t CFG = HEM_CFG_PROOF,
    parameter int unsigned MAX_WEIGHT = 2 ** CFG.weight_w - 1,
    parameter int unsigned MAX_FRAMES = 2 ** CFG.frames_w - 1,
    parameter bit CHECK_RULES = 1'b1,
    parameter bit CHECK_BOUND = 1'b1,
    parameter bit CHECK_GAP = 1'b0,
    localparam int unsigned P = CFG.partitions,
    localparam int unsigned WAIT_W = $clog2(MAX_WEIGHT * MAX_FRAMES + 3) + 2
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic      [       P-1:0]               queue_valid_i,
    input hem_cmd_t  [       P-1:0]               queue_head_i,
    input logic      [       P-1:0][WEIGHT_W-1:0] weight_i,
    input logic      [WEIGHT_W-1:0]               max_weight_i,
    input logic      [       P-1:0]               cpl_drain_i,      // host frees a ring place
    input logic                                   cpl_valid_i,
    input logic      [  PART_W-1:0]               cpl_partition_i,
    input logic                                   grant_ready_i,
    input logic                                   step_valid_i,
    input hem_step_t                              step_i
);

  localparam int unsigned RING_PLACES = 2;
  localparam int unsigned READY_DELAY = 1;  // cycles a grant may wait for the engine
  localparam int unsigned STEP_DELAY = 2;  // cycles from a grant to its step

  logic [P-1:0] queue_pop_o;
  logic grant_valid_o;
  hem_grant_t grant_o;
  logic [P-1:0][RING_IDX_W-1:0] cpl_free;

  // Suspended VRFs are not part of these proofs.
  // verilator lint_off PINCONNECTEMPTY
  hem_sched #(
      .CFG(CFG)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .queue_valid_i  (queue_valid_i),
      .queue_head_i   (queue_head_i),
      .queue_pop_o    (queue_pop_o),
      .weight_i       (weight_i),
      .max_weight_i   (max_weight_i),
      .cpl_free_i     (cpl_free),
      .cpl_valid_i    (cpl_valid_i),
      .cpl_partition_i(cpl_partition_i),
      .grant_valid_o  (grant_valid_o),
      .grant_ready_i  (grant_ready_i),
      .grant_o        (grant_o),
      .step_valid_i   (step_valid_i),
      .step_i         (step_i),
      .others_wait_o  (),
      .suspended_vrf_o()
  );
  // verilator lint_on PINCONNECTEMPTY

  hem_sched_check #(
      .CFG        (CFG),
      .CHECK_RULES(CHECK_RULES),
      .CHECK_BOUND(CHECK_BOUND),
      .GAP_LIMIT  (CHECK_GAP ? CFG.frame_len : 0),
      .WAIT_W     (WAIT_W < 8 ? 8 : WAIT_W)
  ) u_check (
      .clk            (clk),
      .rst_n          (rst_n),
      .queue_valid_i  (queue_valid_i),
      .queue_pop_o    (queue_pop_o),
      .weight_i       (weight_i),
      .max_weight_i   (max_weight_i),
      .cpl_free_i     (cpl_free),
      .cpl_valid_i    (cpl_valid_i),
      .cpl_partition_i(cpl_partition_i),
      .grant_valid_o  (grant_valid_o),
      .grant_ready_i  (grant_ready_i),
      .grant_o        (grant_o),
      .step_valid_i   (step_valid_i),
      .step_i         (step_i),
      .dut_state_i    (u_dut.state_q),
      .dut_active_i   (u_dut.active_q),
      .dut_susp_i     (u_dut.susp_q),
      .dut_started_i  (u_dut.started_q),
      .dut_cpl_valid_i(u_dut.cpl_valid_q),
      .dut_cpl_partition_i(u_dut.cpl_partition_q),
      .dut_deficit_i  (u_dut.deficit_q),
      .dut_elig_i     (u_dut.elig_q),
      .dut_round_i    (u_dut.round_q),
      .dut_round_start_i(u_dut.round_start),
      .dut_pick_i     (u_dut.pick_q),
      .dut_charge_frames_valid_i(u_dut.charge_frames_valid_q),
      .dut_charge_frames_partition_i(u_dut.charge_frames_partition_q),
      .dut_charge_frames_i(u_dut.charge_frames_q),
      .dut_charge_amount_valid_i(u_dut.charge_amount_valid_q),
      .dut_charge_amount_partition_i(u_dut.charge_amount_partition_q),
      .dut_charge_amount_i(u_dut.charge_amount_q)
  );

  // RESET
  // The proof starts from this register's initial value, which holds the
  // reset for the first cycle only.
  // verilator lint_off PROCASSINIT
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end
  // verilator lint_on PROCASSINIT

  // COMPLETION RING
  // Places free up when the host drains, and a posted completion takes one
  // in the next cycle, as the completion writer reports them.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_free <= '0;
    end else begin
      for (int unsigned p = 0; p < P; p++) begin
        logic post;
        post = cpl_valid_i && cpl_partition_i == PART_W'(p);
        cpl_free[p] <= cpl_free[p] + RING_IDX_W'(cpl_drain_i[p]) - RING_IDX_W'(post);
      end
    end
  end

  // ENGINE DELAYS
  logic [1:0] ready_wait_q;
  logic [1:0] step_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_wait_q <= '0;
      step_wait_q  <= '0;
    end else begin
      ready_wait_q <= (grant_valid_o && !grant_ready_i) ? ready_wait_q + 1'b1 : '0;
      step_wait_q  <= (u_check.outstanding_q && !step_valid_i) ? step_wait_q + 1'b1 : '0;
    end
  end

  // ENVIRONMENT
  // Weights and the largest weight are fixed after reset.
  logic [P-1:0][WEIGHT_W-1:0] weight_q;
  logic [WEIGHT_W-1:0] max_weight_q;

  always_ff @(posedge clk) begin
    weight_q     <= weight_i;
    max_weight_q <= max_weight_i;
  end

  always_comb begin
    assume (rst_n == started_q);
    assume (queue_head_i == '0);  // commands carry no control
    assume (step_i.ctx == '0);
    assume (int'(max_weight_i) <= MAX_WEIGHT);
    assume (!started_q || (weight_i == weight_q && max_weight_i == max_weight_q));
    assume (u_check.rule_weight);
    assume (u_check.rule_step);
    assume (u_check.rule_cpl);
    assume (u_check.rule_queue);
    assume (!step_valid_i || int'(step_i.frames) <= MAX_FRAMES);
    assume (!grant_valid_o || grant_ready_i || int'(ready_wait_q) < READY_DELAY);
    assume (!u_check.outstanding_q || step_valid_i || int'(step_wait_q) < STEP_DELAY);
    for (int unsigned p = 0; p < P; p++) begin
      assume (int'(cpl_free[p]) + int'(cpl_drain_i[p]) <= RING_PLACES);
      assume (cpl_free[p] >= u_check.started_q[p]);
    end
  end

  // The largest step the checker has seen is one the environment can give.
  always_comb begin
    if (rst_n) begin
      assert (int'(u_check.frames_max_q) <= MAX_FRAMES);
    end
  end

endmodule
