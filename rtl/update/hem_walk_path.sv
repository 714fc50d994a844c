// Range walk path capture: both lanes' rewritten paths, the judge of a batch and its separator.
module hem_walk_path
  import hem_pkg::*;
#(
    parameter hem_cfg_t CFG = HEM_CFG_FULL,
    localparam int unsigned LANES = 2
) (
    input logic clk,
    input logic rst_n,
    input logic clear_i,  // probe wave accepted
    input logic enable_i,  // probe or read in flight
    input logic [WAVE_ID_W-1:0] wave_i,
    input hem_walk_req_t req_i,
    input logic [LANES-1:0][ADDR_W-1:0] key_i,
    input logic [LANES-1:0][CODE_W-1:0] code_i,
    input logic dual_i,  // both lanes probe the cursor after an error
    input logic [LANES-1:0] probed_i,
    input logic [MAX_STAGES-1:0] written_i,  // node already rewritten by this walk
    input logic [MAX_STAGES-1:0][PTR_W-1:0] written_ptr_i,
    input hem_tap_root_t [LANES-1:0] tap_root_i,
    input hem_tap_node_t [LANES-1:0][1:0][MAX_STAGES-1:0] tap_node_i,
    input hem_probe_rsp_t [LANES-1:0] probe_rsp_i,
    output logic [LANES-1:0] busy_o,
    output logic [LANES-1:0] rsp_seen_o,
    output logic captured_o,
    output logic root_valid_o,
    output logic [LANES-1:0] lane_bad_o,
    output logic path_bad_o,  // a stage with no good word
    output logic double_bad_o,  // and read bad in both replicas
    output logic [STAGE_W-1:0] missing_stage_o,
    output logic [PTR_W-1:0] missing_ptr_o,
    output logic missing_root_o,  // the missing word is the root entry
    output logic [LANES-1:0] missing_bad_o,  // lanes that read it uncorrectable
    output logic [LANES-1:0][MAX_STAGES-1:0] pend_o,
    output logic [LANES-1:0][MAX_STAGES-1:0][PTR_W-1:0] ptr_o,  // lane 0 gives the path view
    output hem_node_t [LANES-1:0][MAX_STAGES-1:0] node_o,
    output logic sep_valid_o,
    output logic [ADDR_W-1:0] sep_addr_o,
    output logic [CODE_W-1:0] sep_code_o,
    output logic sep_parent_o,
    output logic sep_second_valid_o,
    output logic [ADDR_W-1:0] sep_second_addr_o,
    output logic [CODE_W-1:0] sep_second_code_o,
    output logic ahead_ready_o,  // separator registered and compared
    output logic ahead_go_o,  // and inside the range
    output logic [ADDR_W-1:0] ahead_addr_o,
    output logic [CODE_W-1:0] ahead_code_o,
    output logic ahead_second_o,
    output logic ahead_second_go_o,
    output logic [ADDR_W-1:0] ahead_second_addr_o,
    output logic [CODE_W-1:0] ahead_second_code_o
);

  localparam int unsigned LEAF_STAGE = CFG.stages - 1;
  localparam int unsigned PARENT_STAGE = (CFG.stages > 1) ? CFG.stages - 2 : 0;

  // LANE CAPTURE
  logic           [LANES-1:0]                             root_seen;
  logic           [LANES-1:0]                             root_bad;
  hem_root_t      [LANES-1:0]                             root;
  hem_probe_rsp_t [LANES-1:0]                             rsp;
  logic           [LANES-1:0][MAX_STAGES-1:0]             seen;
  logic           [LANES-1:0][MAX_STAGES-1:0]             bad;
  logic           [LANES-1:0][MAX_STAGES-1:0][ PTR_W-1:0] ptr;
  hem_node_t      [LANES-1:0][MAX_STAGES-1:0]             node;
  logic           [LANES-1:0][MAX_STAGES-1:0]             change;
  logic           [LANES-1:0][MAX_STAGES-1:0]             next_valid;
  logic           [LANES-1:0][MAX_STAGES-1:0][ADDR_W-1:0] next_addr;
  logic           [LANES-1:0][MAX_STAGES-1:0][CODE_W-1:0] next_code;
  logic           [LANES-1:0][MAX_STAGES-1:0]             second_valid;
  logic           [LANES-1:0][MAX_STAGES-1:0][ADDR_W-1:0] second_addr;
  logic           [LANES-1:0][MAX_STAGES-1:0][CODE_W-1:0] second_code;
  logic           [LANES-1:0][MAX_STAGES-1:0][ PTR_W-1:0] child;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    hem_walk_rewrite #(
        .CFG(CFG)
    ) u_rewrite (
        .clk           (clk),
        .rst_n         (rst_n),
        .clear_i       (clear_i),
        .enable_i      (enable_i),
        .wave_i        (wave_i),
        .family_i      (req_i.family),
        .key_i         (key_i[lane]),
        .code_i        (code_i[lane]),
        .from_i        (req_i.from),
        .to_i          (req_i.to),
        .below_i       (req_i.below),
        .len_i         (req_i.len),
        .value_i       (req_i.value),
        .tap_root_i    (tap_root_i[lane]),
        .tap_node_i    (tap_node_i[lane]),
        .probe_rsp_i   (probe_rsp_i[lane]),
        .busy_o        (busy_o[lane]),
        .root_seen_o   (root_seen[lane]),
        .root_bad_o    (root_bad[lane]),
        .root_o        (root[lane]),
        .rsp_seen_o    (rsp_seen_o[lane]),
        .rsp_o         (rsp[lane]),
        .seen_o        (seen[lane]),
        .bad_o         (bad[lane]),
        .ptr_o         (ptr[lane]),
        .node_o        (node[lane]),
        .change_o      (change[lane]),
        .next_valid_o  (next_valid[lane]),
        .next_addr_o   (next_addr[lane]),
        .next_code_o   (next_code[lane]),
        .second_valid_o(second_valid[lane]),
        .second_addr_o (second_addr[lane]),
        .second_code_o (second_code[lane]),
        .child_o       (child[lane])
    );
  end

  // A lane whose path reached the leaf with no bad word is judged as soon as
  // the leaf is rewritten, three cycles before its answer comes, so that the
  // next probe makes the following slot.
  logic [LANES-1:0] path_clean;

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      path_clean[lane] = root_seen[lane] && !root_bad[lane] && root[lane].valid
          && seen[lane][LEAF_STAGE] && (seen[lane] & bad[lane]) == '0;
    end
  end

  assign captured_o = enable_i && (rsp_seen_o | path_clean | ~probed_i) == '1 && busy_o == '0;

  // PATH VIEW
  // After an error both lanes hold the same path, one replica each. Each
  // stage is taken from lane 0 unless its word there is missing or bad.
  logic      [MAX_STAGES-1:0]            good0;
  logic      [MAX_STAGES-1:0]            good1;
  logic      [MAX_STAGES-1:0]            pick1;
  logic      [MAX_STAGES-1:0]            view_seen;
  logic      [MAX_STAGES-1:0][PTR_W-1:0] view_ptr;
  hem_node_t [MAX_STAGES-1:0]            view_node;
  logic      [MAX_STAGES-1:0]            view_change;
  logic      [MAX_STAGES-1:0][PTR_W-1:0] view_child;
  logic                                  root_good;
  hem_root_t                             view_root;

  always_comb begin
    good0 = seen[0] & ~bad[0];
    good1 = seen[1] & ~bad[1];
    pick1 = dual_i ? ~good0 : '0;
    for (int unsigned stage = 0; stage < MAX_STAGES; stage++) begin
      view_seen[stage]   = pick1[stage] ? good1[stage] : seen[0][stage];
      view_ptr[stage]    = pick1[stage] ? ptr[1][stage] : ptr[0][stage];
      view_node[stage]   = pick1[stage] ? node[1][stage] : node[0][stage];
      view_change[stage] = pick1[stage] ? change[1][stage] : change[0][stage];
      view_child[stage]  = pick1[stage] ? child[1][stage] : child[0][stage];
    end
    root_good = (root_seen[0] && !root_bad[0]) || (root_seen[1] && !root_bad[1]);
    view_root = (root_seen[0] && !root_bad[0]) ? root[0] : root[1];
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      lane_bad_o[lane] = probed_i[lane] && ((rsp_seen_o[lane] && rsp[lane].error)
          || (root_seen[lane] && root_bad[lane])
          || |(seen[lane] & bad[lane]));
    end
  end

  assign root_valid_o = view_root.valid;
  assign ptr_o[0]     = view_ptr;
  assign ptr_o[1]     = ptr[1];
  assign node_o[0]    = view_node;
  assign node_o[1]    = node[1];

  // MISSING WORDS
  // A lane stops reading below a bad word. When the two replicas are bad in
  // different words of one path, the first stage with no good word was read
  // by one lane at most, and a maintenance read fetches both replicas of it.
  // A stage read bad in both replicas fails the walk.
  always_comb begin
    logic found;
    found           = 1'b0;
    path_bad_o      = !root_good;
    double_bad_o    = !root_good;
    missing_stage_o = '0;
    missing_ptr_o   = '0;
    missing_root_o  = !root_good;
    missing_bad_o   = root_seen & root_bad;
    if (root_good && view_root.valid) begin
      for (int unsigned stage = 0; stage < CFG.stages; stage++) begin
        if (!found && STAGE_W'(stage) >= view_root.stage && !(good0[stage] || good1[stage])) begin
          found = 1'b1;
          path_bad_o = 1'b1;
          double_bad_o = seen[0][stage] && seen[1][stage];
          missing_bad_o = {seen[1][stage] && bad[1][stage], seen[0][stage] && bad[0][stage]};
          missing_stage_o = STAGE_W'(stage);
          missing_ptr_o   = (STAGE_W'(stage) == view_root.stage) ? view_root.ptr
              : view_child[(stage+MAX_STAGES-1)%MAX_STAGES];
        end
      end
    end
  end

  // JUDGE
  // Writes still to make, one per node, and the separator after the last
  // leaf: the next entry in the lowest ancestor that has one.
  logic last_lane;

  always_comb begin
    for (int unsigned stage = 0; stage < MAX_STAGES; stage++) begin
      pend_o[0][stage] = view_seen[stage] && view_change[stage]
          && !(written_i[stage] && written_ptr_i[stage] == view_ptr[stage]);
      pend_o[1][stage] = !dual_i && probed_i[1] && seen[1][stage] && change[1][stage]
          && !(written_i[stage] && written_ptr_i[stage] == ptr[1][stage])
          && !(view_seen[stage] && view_ptr[stage] == ptr[1][stage]);
    end
  end

  assign last_lane = !dual_i && probed_i[1];

  always_comb begin
    sep_valid_o        = 1'b0;
    sep_addr_o         = '0;
    sep_code_o         = '0;
    sep_parent_o       = 1'b0;
    sep_second_valid_o = 1'b0;
    sep_second_addr_o  = '0;
    sep_second_code_o  = '0;
    for (int unsigned stage = 0; stage < LEAF_STAGE; stage++) begin
      logic lane;
      logic in_path;
      lane    = last_lane || pick1[stage];
      in_path = last_lane ? seen[1][stage] : view_seen[stage];
      if (in_path && next_valid[lane][stage]) begin
        sep_valid_o        = 1'b1;
        sep_addr_o         = next_addr[lane][stage];
        sep_code_o         = next_code[lane][stage];
        sep_parent_o       = stage == LEAF_STAGE - 1;
        sep_second_valid_o = second_valid[lane][stage];
        sep_second_addr_o  = second_addr[lane][stage];
        sep_second_code_o  = second_code[lane][stage];
      end
    end
  end

  // SEPARATOR AHEAD
  // The separator comes from the leaf's ancestors, which arrive three cycles
  // before the leaf. It is registered and compared while the leaf is still in
  // the rewrite pipeline, so that a batch with no writes above the leaves can
  // offer the next probe in the cycle after the leaf, in time for the next
  // slot.
  logic              upper_done;
  logic              ahead_stable_q;
  logic              ahead_cmp_q;
  logic              ahead_valid_q;
  logic [ADDR_W-1:0] ahead_addr_q;
  logic [CODE_W-1:0] ahead_code_q;
  logic              ahead_second_q;
  logic [ADDR_W-1:0] ahead_second_addr_q;
  logic [CODE_W-1:0] ahead_second_code_q;
  logic              ahead_go_q;
  logic              ahead_second_go_q;

  assign upper_done = CFG.stages > 1 && !dual_i && seen[0][PARENT_STAGE]
      && (!probed_i[1] || seen[1][PARENT_STAGE]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ahead_stable_q <= 1'b0;
      ahead_cmp_q    <= 1'b0;
    end else begin
      ahead_stable_q <= enable_i && upper_done && !clear_i;
      ahead_cmp_q    <= enable_i && ahead_stable_q && !clear_i;
    end
  end

  always_ff @(posedge clk) begin
    ahead_valid_q       <= sep_valid_o;
    ahead_addr_q        <= sep_addr_o;
    ahead_code_q        <= sep_code_o;
    ahead_second_q      <= sep_parent_o && sep_second_valid_o;
    ahead_second_addr_q <= sep_second_addr_o;
    ahead_second_code_q <= sep_second_code_o;
    ahead_go_q          <= ahead_valid_q && ahead_addr_q <= req_i.to;
    ahead_second_go_q   <= ahead_second_q && ahead_second_addr_q <= req_i.to;
  end

  assign ahead_ready_o       = ahead_cmp_q;
  assign ahead_go_o          = ahead_go_q;
  assign ahead_addr_o        = ahead_addr_q;
  assign ahead_code_o        = ahead_code_q;
  assign ahead_second_o      = ahead_second_q;
  assign ahead_second_go_o   = ahead_second_go_q;
  assign ahead_second_addr_o = ahead_second_addr_q;
  assign ahead_second_code_o = ahead_second_code_q;

  logic unused_ok;
  assign unused_ok = ^{rsp[0].valid, rsp[0].wave, rsp[0].root_valid, rsp[0].cand_valid,
                       rsp[0].cand, rsp[1].valid, rsp[1].wave, rsp[1].root_valid,
                       rsp[1].cand_valid, rsp[1].cand, req_i.vrf, req_i.frames};

  // ASSERTIONS
  // Lint reads the reset in disable iff as a synchronous use of rst_n.
  // verilator lint_off SYNCASYNCNET
`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) captured_o |-> probed_i[0])
  else $error("hem_walk_path: path captured with no probe on lane 0");
`endif
  // verilator lint_on SYNCASYNCNET

endmodule
