// Proof harness of lookup answers on both lanes across a command sequence, against a brute-force match.
module tb_formal_e2e
  import hem_pkg::*;
#(
    parameter hem_cfg_t CFG = HEM_CFG_PROOF,
    parameter int unsigned DONE_BY = 104,  // cycle by which every command has completed
    localparam int unsigned SLOT_W = $clog2(CFG.frame_len),
    localparam int unsigned KEY_BITS = CFG.key_w4,
    localparam int unsigned VRF_BITS = $clog2(CFG.vrfs),
    localparam int unsigned COMMANDS = 2
) (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic [           1:0]                    lookup_valid_i,
    input logic [           1:0]                    lookup_family_i,
    input logic [           1:0][VRF_BITS-1:0]      lookup_vrf_i,
    input logic [           1:0][KEY_BITS-1:0]      lookup_key_i,
    input logic [  COMMANDS-1:0]                    route_family_i,
    input logic [  COMMANDS-1:0][VRF_BITS-1:0]      route_vrf_i,
    input logic [  COMMANDS-1:0][   LEN_W-1:0]      route_len_i,
    input logic [  COMMANDS-1:0][KEY_BITS-1:0]      route_prefix_i,
    input logic [  COMMANDS-1:0][    NH_W-1:0]      route_next_hop_i
);

  localparam int unsigned LATENCY = lookup_latency(CFG);
  localparam int unsigned CYCLE_W = 8;
  localparam int unsigned COUNT_W = $clog2(COMMANDS + 1);
  localparam int unsigned INDEX_W = $clog2(COMMANDS);
  localparam int unsigned CHUNK_FRAMES = 7;  // largest chunk a 3-bit frame count reaches

  // Command 0 inserts its route and command 1 deletes its own, which is
  // the inserted one or another.
  localparam hem_opcode_e OPCODES[COMMANDS] = '{OP_INSERT, OP_DELETE};

  // SCOPE
  // Both families are driven. At the proof size they have equal key widths,
  // fan-outs and depths, but each has its own level memories and classes.
  // Routes stay within the tree lengths (0 to the key width), so the overflow
  // table never holds an entry and its answer is no match. Every VRF is in
  // partition 0, the map's reset state, so the map's answer is that partition.
  // The scrubber is left out: with no bit error it writes nothing, and its
  // frames would only delay the engine. Request keys carry no bits outside
  // the tree key, and tags are zero.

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
  logic walk_busy;
  logic walk_wave_valid;
  logic walk_wave_soon;
  logic walk_wave_soon_unless_wait;
  hem_wave_t walk_wave;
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
  hem_req_t [1:0] req;
  logic [1:0] req_ready;
  logic [1:0] rsp_valid;
  hem_rsp_t [1:0] rsp;
  hem_ovf_query_t [1:0] ovf_query;
  hem_tap_root_t [1:0] tap_root;
  hem_tap_default_t [1:0] tap_default;
  hem_tap_node_t [1:0][1:0][MAX_STAGES-1:0] tap_node;
  hem_probe_rsp_t [1:0] probe_rsp;

  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    always_comb begin
      req[lane] = '0;
      req[lane].vrf = VRF_W'(lookup_vrf_i[lane]);
      req[lane].family = lookup_family_i[lane];
      if (lookup_family_i[lane]) begin
        req[lane].key[KEY_W-1-:KEY_BITS] = lookup_key_i[lane];
      end else begin
        req[lane].key[KEY_BITS-1:0] = lookup_key_i[lane];
      end
    end

    hem_lane #(
        .CFG(CFG)
    ) u_lane (
        .clk          (clk),
        .rst_n        (rst_n),
        .slot_i       (slot),
        .init_done_i  (init_done),
        .req_valid_i  (lookup_valid_i[lane]),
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
        .ovf_result_i ('0),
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

  // VRF MAP ANSWER
  // A query is answered in the next cycle, as the map does for partition 0.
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
      .ovf_probe_rsp_i('0),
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
      .clk                    (clk),
      .rst_n                  (rst_n),
      .slot_i                 (slot),
      .chunk_frames_i         (CHUNK_W'(CHUNK_FRAMES)),
      .others_wait_i          (1'b0),
      .walk_valid_i           (walk_valid),
      .walk_ready_o           (walk_ready),
      .walk_i                 (walk),
      .walk_done_o            (walk_done),
      .walk_rsp_o             (walk_rsp),
      .busy_o                 (walk_busy),
      .wave_valid_o           (walk_wave_valid),
      .wave_soon_o            (walk_wave_soon),
      .wave_soon_unless_wait_o(walk_wave_soon_unless_wait),
      .wave_ready_i           (wave_ready),
      .wave_o                 (walk_wave),
      .wave_id_i              (wave_id),
      .wave_done_i            (wave_done),
      .wave_done_id_i         (wave_done_id),
      .tap_root_i             (tap_root),
      .tap_node_i             (tap_node),
      .probe_rsp_i            (probe_rsp),
      .ecc_event_o            ()
  );
  // verilator lint_on PINCONNECTEMPTY

  // WAVE SELECT
  // As in the top, with no other partition waiting.
  assign wave_valid = walk_busy ? walk_wave_valid : engine_wave_valid;
  assign wave_soon = walk_busy ? walk_wave_soon || (walk_wave_valid && !wave_ready)
      || walk_wave_soon_unless_wait : engine_wave_soon;
  assign wave = walk_busy ? walk_wave : engine_wave;
  assign engine_wave_ready = !walk_busy && wave_ready;

  // GRANT PORT
  // Each command is granted as soon as init is done and the one before has
  // completed. A step that ends unfinished is granted again with its cursor.
  typedef enum logic [1:0] {
    GRANT_WAIT   = 2'd0,
    GRANT_OFFER  = 2'd1,
    GRANT_RUN    = 2'd2,
    GRANT_RESUME = 2'd3
  } grant_state_e;

  grant_state_e grant_state_q;
  logic [COUNT_W-1:0] done_q;  // commands completed
  logic [COUNT_W-1:0] started_q;  // commands granted at least once
  hem_ctx_t resume_q;
  logic cpl_fire;
  logic [INDEX_W-1:0] current;

  assign cpl_fire = cpl_valid;
  assign current  = (done_q < COUNT_W'(COMMANDS)) ? INDEX_W'(done_q) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_state_q <= GRANT_WAIT;
      done_q        <= '0;
      started_q     <= '0;
      resume_q      <= '0;
    end else begin
      case (grant_state_q)
        GRANT_WAIT: begin
          if (init_done && done_q < COUNT_W'(COMMANDS)) grant_state_q <= GRANT_OFFER;
        end
        GRANT_OFFER, GRANT_RESUME: begin
          if (grant_ready) begin
            grant_state_q <= GRANT_RUN;
            if (grant_state_q == GRANT_OFFER) started_q <= started_q + 1'b1;
          end
        end
        default: begin
          if (step_valid && !step.finished) begin
            resume_q      <= step.ctx;
            grant_state_q <= GRANT_RESUME;
          end
          if (cpl_fire) begin
            done_q <= done_q + 1'b1;
            grant_state_q <= GRANT_WAIT;
          end
        end
      endcase
    end
  end

  always_comb begin
    grant = '0;
    grant.partition = '0;
    grant.cmd.opcode = OPCODES[current];
    grant.cmd.family = route_family_i[current];
    grant.cmd.vrf = VRF_W'(route_vrf_i[current]);
    grant.cmd.len = route_len_i[current];
    if (route_family_i[current]) begin
      grant.cmd.prefix[KEY_W-1-:KEY_BITS] = route_prefix_i[current];
    end else begin
      grant.cmd.prefix[KEY_BITS-1:0] = route_prefix_i[current];
    end
    grant.cmd.next_hop = route_next_hop_i[current];
    grant.cmd.cookie = COOKIE_W'(current);
    grant.ctx = (grant_state_q == GRANT_RESUME) ? resume_q : '0;
    grant_valid = grant_state_q inside {GRANT_OFFER, GRANT_RESUME};
  end

  // BRUTE-FORCE MODEL
  // Table t is the route set after the first t commands, one place per
  // command. An insert replaces a route of the same VRF, family and prefix,
  // and a delete removes it.
  typedef logic [COMMANDS-1:0] table_t;

  typedef struct packed {
    logic                family;
    logic [VRF_BITS-1:0] vrf;
    logic [LEN_W-1:0]    len;
    logic [KEY_BITS-1:0] prefix;
    logic [NH_W-1:0]     next_hop;
  } route_t;

  typedef route_t [COMMANDS-1:0] route_list_t;

  // Functions take every value as an argument, so that a simulator that
  // keeps them out of line still sees what the always_comb reads.
  function automatic logic [KEY_BITS-1:0] len_mask(logic [LEN_W-1:0] len);
    return ~({KEY_BITS{1'b1}} >> len);
  endfunction

  function automatic logic same_route(route_t a, route_t b);
    return a.family == b.family && a.vrf == b.vrf && a.len == b.len
        && (a.prefix & len_mask(a.len)) == (b.prefix & len_mask(b.len));
  endfunction

  route_list_t route;
  table_t [COMMANDS:0] tables;
  hem_status_e [COMMANDS-1:0] expected_status;

  for (genvar c = 0; c < COMMANDS; c++) begin : g_route
    assign route[c] = '{
            family: route_family_i[c],
            vrf: route_vrf_i[c],
            len: route_len_i[c],
            prefix: route_prefix_i[c],
            next_hop: route_next_hop_i[c]
        };
  end

  always_comb begin
    table_t routes;
    routes = '0;
    tables[0] = routes;
    for (int unsigned c = 0; c < COMMANDS; c++) begin
      logic found;
      found = 1'b0;
      for (int unsigned r = 0; r < c; r++) begin
        if (routes[r] && same_route(route[r], route[c])) begin
          found = 1'b1;
          routes[r] = 1'b0;
        end
      end
      if (OPCODES[c] == OP_INSERT) begin
        routes[c] = 1'b1;
        expected_status[c] = ST_SUCCESS;
      end else begin
        expected_status[c] = found ? ST_SUCCESS : ST_NOT_FOUND;
      end
      tables[c+1] = routes;
    end
  end

  // Longest match of one key over one table, as the lane reports it.
  function automatic hem_rsp_t brute_answer(route_list_t list, table_t routes, logic family,
                                            logic [VRF_BITS-1:0] vrf, logic [KEY_BITS-1:0] key);
    hem_rsp_t answer;
    logic found;
    logic [LEN_W-1:0] best;
    answer = '0;
    answer.status = RSP_MISS;
    found = 1'b0;
    best = '0;
    for (int unsigned r = 0; r < COMMANDS; r++) begin
      if (routes[r] && list[r].family == family && list[r].vrf == vrf
          && (key & len_mask(list[r].len)) == (list[r].prefix & len_mask(list[r].len))
          && (!found || list[r].len > best)) begin
        found = 1'b1;
        best = list[r].len;
        answer.status = (list[r].len == '0) ? RSP_DEFAULT : RSP_HIT;
        answer.length = list[r].len;
        answer.next_hop = list[r].next_hop;
      end
    end
    return answer;
  endfunction

  // LOOKUPS IN FLIGHT
  // Place i holds what lane accepted i + 1 cycles ago, with the commands
  // completed when it entered. Lane order makes the answer leave exactly at
  // the lane latency.
  typedef struct packed {
    logic                valid;
    logic                family;
    logic [VRF_BITS-1:0] vrf;
    logic [KEY_BITS-1:0] key;
    logic [COUNT_W-1:0]  done;
  } flight_t;

  flight_t [1:0][LATENCY-1:0] flight_q;
  logic [1:0] answer_ok;

  for (genvar lane = 0; lane < 2; lane++) begin : g_check
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        flight_q[lane] <= '0;
      end else begin
        // A completion posted in the accept cycle already shows.
        flight_q[lane][0] <= '{
            valid: lookup_valid_i[lane] && req_ready[lane],
            family: lookup_family_i[lane],
            vrf: lookup_vrf_i[lane],
            key: lookup_key_i[lane],
            done: done_q + COUNT_W'(cpl_fire)
        };
        for (int unsigned i = 1; i < LATENCY; i++) begin
          flight_q[lane][i] <= flight_q[lane][i-1];
        end
      end
    end

    // The answer is that of a table from the accept up to the commands
    // started by now.
    flight_t oldest;

    assign oldest = flight_q[lane][LATENCY-1];

    always_comb begin
      logic seen;
      seen = 1'b0;
      for (int unsigned t = 0; t <= COMMANDS; t++) begin
        if (COUNT_W'(t) >= oldest.done && COUNT_W'(t) <= started_q
            && rsp[lane] == brute_answer(route, tables[t], oldest.family, oldest.vrf, oldest.key)) begin
          seen = 1'b1;
        end
      end
      answer_ok[lane] = rsp_valid[lane] == oldest.valid && (!rsp_valid[lane] || seen);
    end
  end

  // RESET
  // The proof starts from this register's initial value, which holds the
  // reset for the first cycle only.
  // verilator lint_off PROCASSINIT
  logic out_of_reset_q = 1'b0;

  always_ff @(posedge clk) begin
    out_of_reset_q <= 1'b1;
  end
  // verilator lint_on PROCASSINIT

  logic [CYCLE_W-1:0] cycle_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q <= '0;
    end else if (cycle_q != '1) begin
      cycle_q <= cycle_q + 1'b1;
    end
  end

  // ENVIRONMENT
  // Routes are fixed from reset and stay within the tree lengths of their
  // family. Lookups name one of the VRFs.
  logic [COMMANDS-1:0] route_family_q;
  logic [COMMANDS-1:0][VRF_BITS-1:0] route_vrf_q;
  logic [COMMANDS-1:0][LEN_W-1:0] route_len_q;
  logic [COMMANDS-1:0][KEY_BITS-1:0] route_prefix_q;
  logic [COMMANDS-1:0][NH_W-1:0] route_next_hop_q;

  always_ff @(posedge clk) begin
    route_family_q   <= route_family_i;
    route_vrf_q      <= route_vrf_i;
    route_len_q      <= route_len_i;
    route_prefix_q   <= route_prefix_i;
    route_next_hop_q <= route_next_hop_i;
  end

  logic routes_ok;
  logic routes_held;

  always_comb begin
    routes_ok = 1'b1;
    for (int unsigned c = 0; c < COMMANDS; c++) begin
      if (int'(route_len_i[c]) > int'(route_family_i[c] ? CFG.key_w6 : CFG.key_w4)) begin
        routes_ok = 1'b0;
      end
    end
    routes_held = route_family_i == route_family_q && route_vrf_i == route_vrf_q
        && route_len_i == route_len_q && route_prefix_i == route_prefix_q
        && route_next_hop_i == route_next_hop_q;
  end

  // A proof holds the reset in the first cycle only. The simulation may
  // reset the harness again between runs.
  always_comb begin
    assume (out_of_reset_q || !rst_n);
`ifdef FORMAL
    assume (rst_n == out_of_reset_q);
`endif
    assume (routes_ok);
    assume (!rst_n || routes_held);
  end

  // ASSERTIONS
  // Every answer on both lanes is the brute-force answer of a table it may see
  assert property (@(posedge clk) !rst_n || answer_ok[0]);
  assert property (@(posedge clk) !rst_n || answer_ok[1]);

  // Every command completes with the model's status
  assert property (@(posedge clk) !rst_n || !cpl_fire || cpl.status == expected_status[current]);

  // The sequence ends within the proof depth
  assert property (@(posedge clk) !rst_n || cycle_q < CYCLE_W'(DONE_BY)
                  || done_q == COUNT_W'(COMMANDS));

  // COVER
  cover property (@(posedge clk) rst_n && done_q == COUNT_W'(1));
  cover property (@(posedge clk) rst_n && done_q == COUNT_W'(COMMANDS) && tables[COMMANDS] == '0);

endmodule
