// Proof harness of lookup answers across one insert and its delete, against a brute-force match.
module tb_formal_e2e
  import hem_pkg::*;
#(
    parameter hem_cfg_t CFG = HEM_CFG_PROOF,
    localparam int unsigned SLOT_W = $clog2(CFG.frame_len),
    localparam int unsigned KEY4_W = CFG.key_w4
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic [      KEY4_W-1:0] lookup_key_i,  // lane 0 key, every cycle
    input logic [      KEY4_W-1:0] route_prefix_i,
    input logic [       LEN_W-1:0] route_len_i,
    input logic [        NH_W-1:0] route_next_hop_i
);

  localparam int unsigned LATENCY = lookup_latency(CFG);
  localparam int unsigned P = CFG.partitions;

  // FRAME
  logic [SLOT_W-1:0] slot;
  logic seq_init_done;
  logic alloc_init_done;
  logic init_done;

  hem_frame #(
      .CFG(CFG)
  ) u_frame (
      .clk   (clk),
      .rst_n (rst_n),
      .slot_o(slot)
  );

  assign init_done = seq_init_done && alloc_init_done;

  // MAINTENANCE SEQUENCER
  // The scrubber stays idle.
  logic wave_valid;
  logic wave_soon;
  logic wave_ready;
  hem_wave_t wave;
  logic [WAVE_ID_W-1:0] wave_id;
  logic wave_done;
  logic [WAVE_ID_W-1:0] wave_done_id;
  logic engine_wave_valid;
  logic engine_wave_soon;
  logic engine_wave_ready;
  hem_wave_t engine_wave;
  hem_probe_t [1:0] probe;
  hem_mnt_root_t mnt_root;
  hem_mnt_default_t mnt_default;
  hem_mnt_node_t [1:0][MAX_STAGES-1:0] mnt_node;
  hem_mnt_ovf_t mnt_ovf;
  hem_ovf_probe_t ovf_probe;

  // verilator lint_off PINCONNECTEMPTY
  hem_maint_seq #(
      .CFG(CFG)
  ) u_maint_seq (
      .clk           (clk),
      .rst_n         (rst_n),
      .slot_i        (slot),
      .init_done_o   (seq_init_done),
      .wave_valid_i  (wave_valid),
      .wave_soon_i   (wave_soon),
      .wave_ready_o  (wave_ready),
      .wave_i        (wave),
      .wave_id_o     (wave_id),
      .wave_done_o   (wave_done),
      .wave_done_id_o(wave_done_id),
      .scrub_valid_i (1'b0),
      .scrub_ready_o (),
      .scrub_wave_i  ('0),
      .scrub_period_i(8'd0),
      .scrub_done_o  (),
      .probe_o       (probe),
      .mnt_root_o    (mnt_root),
      .mnt_default_o (mnt_default),
      .mnt_node_o    (mnt_node),
      .mnt_ovf_o     (mnt_ovf),
      .ovf_probe_o   (ovf_probe)
  );

  // LANES
  // Lane 0 looks up a free IPv4 key of VRF 0 in every cycle it accepts. Lane
  // 1 only serves the engine's probes.
  hem_req_t [1:0] req;
  logic [1:0] req_valid;
  logic [1:0] req_ready;
  logic [1:0] rsp_valid;
  hem_rsp_t [1:0] rsp;
  hem_ovf_query_t [1:0] ovf_query;
  hem_ovf_result_t [1:0] ovf_result;
  hem_tap_root_t [1:0] tap_root;
  hem_tap_default_t [1:0] tap_default;
  hem_tap_node_t [1:0][1:0][MAX_STAGES-1:0] tap_node;
  hem_probe_rsp_t [1:0] probe_rsp;
  hem_ovf_probe_rsp_t ovf_probe_rsp;

  always_comb begin
    req = '0;
    req[0].key[KEY4_W-1:0] = lookup_key_i;
    req[0].family = FAM_V4;
    req_valid = 2'b01;
  end

  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    hem_lane #(
        .CFG(CFG)
    ) u_lane (
        .clk          (clk),
        .rst_n        (rst_n),
        .slot_i       (slot),
        .init_done_i  (init_done),
        .req_valid_i  (req_valid[lane]),
        .req_ready_o  (req_ready[lane]),
        .req_i        (req[lane]),
        .rsp_valid_o  (rsp_valid[lane]),
        .rsp_o        (rsp[lane]),
        .probe_i      (probe[lane]),
        .probe_rsp_o  (probe_rsp[lane]),
        .mnt_root_i   (mnt_root),
        .tap_root_o   (tap_root[lane]),
        .mnt_default_i(mnt_default),
        .tap_default_o(tap_default[lane]),
        .mnt_node_i   (mnt_node),
        .tap_node_o   (tap_node[lane]),
        .ovf_query_o  (ovf_query[lane]),
        .ovf_result_i (ovf_result[lane]),
        .ctr_valid_i  (1'b0),
        .ctr_vrf_i    ('0),
        .ctr_clear_i  (1'b0),
        .ctr_done_o   (),
        .ctr_hit_o    (),
        .ctr_miss_o   (),
        .ctr_error_o  (),
        .ecc_event_o  ()
    );
  end

  // The route is IPv4, so the overflow table never matches and is never
  // probed. It is left out of the proof.
  assign ovf_result    = '0;
  assign ovf_probe_rsp = '0;

  // NODE ALLOCATOR
  // The account registers keep their reset values.
  logic adm_valid;
  hem_adm_req_t adm;
  logic adm_done;
  hem_adm_rsp_t adm_rsp;
  logic adm_release;
  logic pop_valid;
  logic [CLASS_W-1:0] pop_class;
  logic pop_done;
  logic [PTR_W-1:0] pop_ptr;
  logic free_valid;
  logic free_ready;
  hem_free_t free;

  hem_alloc #(
      .CFG(CFG)
  ) u_alloc (
      .clk                 (clk),
      .rst_n               (rst_n),
      .init_done_o         (alloc_init_done),
      .adm_valid_i         (adm_valid),
      .adm_i               (adm),
      .adm_done_o          (adm_done),
      .adm_rsp_o           (adm_rsp),
      .adm_release_i       (adm_release),
      .pop_valid_i         (pop_valid),
      .pop_class_i         (pop_class),
      .pop_done_o          (pop_done),
      .pop_ptr_o           (pop_ptr),
      .free_valid_i        (free_valid),
      .free_ready_o        (free_ready),
      .free_i              (free),
      .acct_partition_i    ('0),
      .acct_class_i        ('0),
      .acct_write_valid_i  (1'b0),
      .acct_write_cap_i    (1'b0),
      .acct_write_value_i  ('0),
      .acct_write_done_o   (),
      .acct_write_refused_o(),
      .acct_reservation_o  (),
      .acct_cap_o          (),
      .acct_used_o         (),
      .class_free_o        (),
      .class_deferred_o    ()
  );

  // VRF MAP
  // Every VRF is in partition 0, the map's reset state, so a query is
  // answered in the next cycle with partition 0. The map itself is left out
  // of the proof.
  hem_map_req_t part_query;
  hem_map_rsp_t part_answer;
  hem_route_delta_t route_delta;
  hem_vrf_use_t engine_vrf;
  hem_vrf_use_t fault_set;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      part_answer <= '0;
    end else begin
      part_answer <= '{valid: part_query.valid && !part_answer.valid, ok: 1'b1, partition: '0,
                       faulted: 1'b0};
    end
  end

  logic unused_ok;
  assign unused_ok = ^{mnt_ovf, ovf_probe, ovf_query, route_delta, engine_vrf, fault_set,
                       part_query.vrf, part_query.partition};

  // TREE UPDATE ENGINE AND RANGE WALK
  logic grant_valid;
  logic grant_ready;
  hem_grant_t grant;
  logic step_valid;
  hem_step_t step;
  logic cpl_valid;
  hem_cpl_req_t cpl;
  logic walk_valid;
  logic walk_ready;
  hem_walk_req_t walk;
  logic walk_done;
  hem_walk_rsp_t walk_rsp;

  hem_tree_engine #(
      .CFG(CFG)
  ) u_tree_engine (
      .clk            (clk),
      .rst_n          (rst_n),
      .slot_i         (slot),
      .grant_valid_i  (grant_valid),
      .grant_ready_o  (grant_ready),
      .grant_i        (grant),
      .step_valid_o   (step_valid),
      .step_o         (step),
      .cpl_valid_o    (cpl_valid),
      .cpl_ready_i    (1'b1),
      .cpl_o          (cpl),
      .part_query_o   (part_query),
      .part_answer_i  (part_answer),
      .route_delta_o  (route_delta),
      .engine_vrf_o   (engine_vrf),
      .adm_valid_o    (adm_valid),
      .adm_o          (adm),
      .adm_done_i     (adm_done),
      .adm_rsp_i      (adm_rsp),
      .adm_release_o  (adm_release),
      .pop_valid_o    (pop_valid),
      .pop_class_o    (pop_class),
      .pop_done_i     (pop_done),
      .pop_ptr_i      (pop_ptr),
      .free_valid_o   (free_valid),
      .free_ready_i   (free_ready),
      .free_o         (free),
      .wave_valid_o   (engine_wave_valid),
      .wave_soon_o    (engine_wave_soon),
      .wave_ready_i   (engine_wave_ready),
      .wave_o         (engine_wave),
      .wave_id_i      (wave_id),
      .wave_done_i    (wave_done),
      .wave_done_id_i (wave_done_id),
      .tap_root_i     (tap_root),
      .tap_default_i  (tap_default),
      .tap_node_i     (tap_node),
      .probe_rsp_i    (probe_rsp),
      .ovf_probe_rsp_i(ovf_probe_rsp),
      .walk_valid_o   (walk_valid),
      .walk_ready_i   (walk_ready),
      .walk_o         (walk),
      .walk_done_i    (walk_done),
      .walk_rsp_i     (walk_rsp),
      .fault_o        (fault_set),
      .ecc_event_o    ()
  );

  hem_range_walk #(
      .CFG(CFG)
  ) u_range_walk (
      .clk                (clk),
      .rst_n              (rst_n),
      .slot_i             (slot),
      .chunk_frames_i     (CHUNK_W'(8)),
      .others_wait_i      (1'b0),
      .walk_valid_i       (walk_valid),
      .walk_ready_o       (walk_ready),
      .walk_i             (walk),
      .walk_done_o        (walk_done),
      .walk_rsp_o         (walk_rsp),
      .engine_wave_valid_i(engine_wave_valid),
      .engine_wave_soon_i (engine_wave_soon),
      .engine_wave_ready_o(engine_wave_ready),
      .engine_wave_i      (engine_wave),
      .wave_valid_o       (wave_valid),
      .wave_soon_o        (wave_soon),
      .wave_ready_i       (wave_ready),
      .wave_o             (wave),
      .wave_id_i          (wave_id),
      .wave_done_i        (wave_done),
      .wave_done_id_i     (wave_done_id),
      .tap_root_i         (tap_root),
      .tap_node_i         (tap_node),
      .probe_rsp_i        (probe_rsp),
      .ecc_event_o        ()
  );
  // verilator lint_on PINCONNECTEMPTY

  // COMMANDS
  // The route is inserted into the empty VRF 0 once init is done and
  // deleted after its completion. A step that ends unfinished is granted
  // again with its cursor.
  typedef enum logic [2:0] {
    CMD_INIT   = 3'd0,
    CMD_OFFER  = 3'd1,
    CMD_RUN    = 3'd2,
    CMD_RESUME = 3'd3,
    CMD_DONE   = 3'd4
  } command_state_e;

  command_state_e command_state_q;
  logic [1:0] epoch_q;  // completions seen
  hem_ctx_t resume_q;
  hem_status_e status_q[2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      command_state_q <= CMD_INIT;
      epoch_q         <= '0;
      resume_q        <= '0;
      status_q[0]     <= ST_SUCCESS;
      status_q[1]     <= ST_SUCCESS;
    end else begin
      case (command_state_q)
        CMD_INIT:   if (init_done) command_state_q <= CMD_OFFER;
        CMD_OFFER, CMD_RESUME: if (grant_ready) command_state_q <= CMD_RUN;
        CMD_RUN: begin
          if (step_valid && !step.finished) begin
            resume_q        <= step.ctx;
            command_state_q <= CMD_RESUME;
          end
          if (cpl_valid) begin
            status_q[epoch_q[0]] <= cpl.status;
            epoch_q <= epoch_q + 1'b1;
            command_state_q <= (epoch_q == 2'd1) ? CMD_DONE : CMD_OFFER;
          end
        end
        default: command_state_q <= CMD_DONE;
      endcase
    end
  end

  always_comb begin
    grant = '0;
    grant.partition = '0;
    grant.cmd.opcode = (epoch_q == 2'd0) ? OP_INSERT : OP_DELETE;
    grant.cmd.family = FAM_V4;
    grant.cmd.len = route_len_i;
    grant.cmd.prefix[KEY4_W-1:0] = route_prefix_i;
    grant.cmd.next_hop = route_next_hop_i;
    grant.cmd.cookie = COOKIE_W'(epoch_q);
    grant.ctx = (command_state_q == CMD_RESUME) ? resume_q : '0;
    grant_valid = command_state_q inside {CMD_OFFER, CMD_RESUME};
  end

  // BRUTE-FORCE ANSWER
  // The table holds no route before the insert and after the delete, and
  // the route alone in between.
  function automatic logic covers(logic [KEY4_W-1:0] key);
    logic [KEY4_W-1:0] mask;
    mask = ~(KEY4_W'({KEY4_W{1'b1}}) >> route_len_i);
    return (key & mask) == (route_prefix_i & mask);
  endfunction

  function automatic logic hit_answer(hem_rsp_t answer);
    return answer.status == RSP_HIT && answer.length == route_len_i
        && answer.next_hop == route_next_hop_i;
  endfunction

  function automatic logic miss_answer(hem_rsp_t answer);
    return answer.status == RSP_MISS && answer.length == '0 && answer.next_hop == '0;
  endfunction

  // LOOKUPS IN FLIGHT
  // Place i holds the lookup accepted i + 1 cycles ago. Lane order makes
  // the answer leave exactly at the lane latency.
  typedef struct packed {
    logic              valid;
    logic [KEY4_W-1:0] key;
    logic [1:0]        epoch;
    logic              active;  // a command was running at the accept
  } flight_t;

  flight_t [LATENCY-1:0] flight_q;
  logic active;

  assign active = command_state_q inside {CMD_RUN, CMD_RESUME};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_q <= '0;
    end else begin
      flight_q[0] <= '{
          valid: req_valid[0] && req_ready[0],
          key: lookup_key_i,
          epoch: epoch_q,
          active: active
      };
      for (int unsigned i = 1; i < LATENCY; i++) begin
        flight_q[i] <= flight_q[i-1];
      end
    end
  end

  // An answer may show the table of the epoch at its accept or at its exit,
  // or the table after a command that ran at either time.
  flight_t oldest;
  logic answer_ok;
  logic route_allowed;
  logic empty_allowed;

  assign oldest = flight_q[LATENCY-1];

  always_comb begin
    logic [3:0][1:0] seen;
    logic [3:0] counted;
    seen    = {epoch_q + 2'd1, epoch_q, oldest.epoch + 2'd1, oldest.epoch};
    counted = {active, 1'b1, oldest.active, 1'b1};
    route_allowed = 1'b0;
    empty_allowed = 1'b0;
    for (int unsigned i = 0; i < 4; i++) begin
      if (counted[i] && seen[i] == 2'd1) begin
        route_allowed = 1'b1;
      end
      if (counted[i] && seen[i] != 2'd1) begin
        empty_allowed = 1'b1;
      end
    end
    answer_ok = !rsp_valid[0] || (miss_answer(rsp[0]) && (empty_allowed || !covers(oldest.key)))
        || (hit_answer(rsp[0]) && route_allowed && covers(oldest.key));
  end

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
  // One IPv4 route of length 1 to 8, its prefix aligned, fixed from reset.
  logic [KEY4_W-1:0] prefix_q;
  logic [LEN_W-1:0] len_q;
  logic [NH_W-1:0] next_hop_q;

  always_ff @(posedge clk) begin
    prefix_q   <= route_prefix_i;
    len_q      <= route_len_i;
    next_hop_q <= route_next_hop_i;
  end

  always_comb begin
    assume (rst_n == started_q);
    assume (route_len_i >= LEN_W'(1) && int'(route_len_i) <= KEY4_W);
    assume (covers(route_prefix_i) && (route_prefix_i & ~(~(KEY4_W'({KEY4_W{1'b1}})
        >> route_len_i))) == '0);
    assume (!started_q || (route_prefix_i == prefix_q && route_len_i == len_q
        && route_next_hop_i == next_hop_q));
  end

  // ASSERTIONS
  // Every answer of lane 0 is the brute-force answer of a table it may see
  assert property (@(posedge clk) !rst_n || answer_ok);

  // Both commands succeed
  assert property (@(posedge clk) !rst_n || epoch_q == '0 || status_q[0] == ST_SUCCESS);
  assert property (@(posedge clk) !rst_n || epoch_q != 2'd2 || status_q[1] == ST_SUCCESS);

  // COVER
  cover property (@(posedge clk) rst_n && epoch_q == 2'd1);
  cover property (@(posedge clk) rst_n && epoch_q == 2'd2);

endmodule
