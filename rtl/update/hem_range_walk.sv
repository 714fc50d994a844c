// Range rewriter: covered-interval walk, offering its waves to the maintenance sequencer.
module hem_range_walk
  import hem_pkg::*;
#(
    parameter hem_cfg_t CFG = HEM_CFG_FULL,
    localparam int unsigned SLOT_W = $clog2(CFG.frame_len)
) (
    input  logic                                                clk,
    input  logic                                                rst_n,
    input  logic           [   SLOT_W-1:0]                      slot_i,
    input  logic           [  CHUNK_W-1:0]                      chunk_frames_i,
    input  logic                                                others_wait_i,
    input  logic                                                walk_valid_i,
    output logic                                                walk_ready_o,
    input  hem_walk_req_t                                       walk_i,
    output logic                                                walk_done_o,
    output hem_walk_rsp_t                                       walk_rsp_o,
    output logic                                                busy_o,
    output logic                                                wave_valid_o,
    output logic                                                wave_soon_o,
    output logic                                                wave_soon_unless_wait_o,
    input  logic                                                wave_ready_i,
    output hem_wave_t                                           wave_o,
    input  logic           [WAVE_ID_W-1:0]                      wave_id_i,
    input  logic                                                wave_done_i,
    input  logic           [WAVE_ID_W-1:0]                      wave_done_id_i,
    input  hem_tap_root_t  [          1:0]                      tap_root_i,
    input  hem_tap_node_t  [          1:0][1:0][MAX_STAGES-1:0] tap_node_i,
    input  hem_probe_rsp_t [          1:0]                      probe_rsp_i,
    output hem_ecc_event_t [          1:0]                      ecc_event_o
);

  localparam int unsigned LEAF_STAGE = CFG.stages - 1;
  localparam int unsigned IDS = 1 << WAVE_ID_W;
  localparam int unsigned LANES = 2;

  typedef enum logic [3:0] {
    S_IDLE      = 4'd0,
    S_PROBE     = 4'd1,
    S_CAPTURE   = 4'd2,
    S_JUDGE     = 4'd3,
    S_BUILD     = 4'd4,
    S_WRITE     = 4'd5,
    S_NEXT      = 4'd6,
    S_DRAIN     = 4'd7,
    S_READ      = 4'd8,
    S_READ_WAIT = 4'd9,
    S_HINT      = 4'd10,
    S_RESUME    = 4'd11
  } state_e;

  state_e                        state_q;

  // REQUEST AND CURSOR
  // The cursor is a full {addr, code} key, and the engine keeps only the
  // address. A chunk that stops keeps the code in the resume table, so that
  // the resume does not read the last leaf of the chunk again.
  hem_walk_req_t                 req_q;
  logic          [   ADDR_W-1:0] cursor_addr_q;
  logic          [   CODE_W-1:0] cursor_code_q;
  logic                          second_valid_q;  // lane 1 probes the next sibling
  logic          [   ADDR_W-1:0] second_addr_q;
  logic          [   CODE_W-1:0] second_code_q;
  logic                          dual_q;  // both lanes probe the cursor after an error
  logic          [WAVE_ID_W-1:0] probe_id_q;
  logic          [    LANES-1:0] probed_q;
  logic                          walk_accept;
  logic                          wave_accept;

  assign walk_ready_o = state_q == S_IDLE;
  assign walk_accept  = walk_valid_i && walk_ready_o;

  // FRAMES
  // A chunk ends at the next node boundary once it has held the engine for B
  // frames, or as soon as another partition waits. Every batch boundary
  // comes after a finished node, so a chunk always makes progress.
  // The chunk length is registered because the offer hint depends on it and
  // must leave this unit from registers. A write of the length therefore takes
  // effect a cycle later.
  logic [FRAMES_W-1:0] frames_q;
  logic [ CHUNK_W-1:0] chunk_frames_q;
  logic                chunk_over;
  logic                chunk_end;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frames_q       <= '0;
      chunk_frames_q <= CHUNK_W'(1);
    end else begin
      chunk_frames_q <= chunk_frames_i;
      if (walk_accept) begin
        frames_q <= walk_i.frames;
      end else if (state_q != S_IDLE && slot_i == '0 && frames_q != '1) begin
        frames_q <= frames_q + 1'b1;
      end
    end
  end

  assign chunk_over = frames_q >= FRAMES_W'(chunk_frames_q);
  assign chunk_end  = chunk_over || others_wait_i;

  // WAVES IN FLIGHT
  logic [IDS-1:0] mine_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mine_q <= '0;
    end else begin
      for (int unsigned id = 0; id < IDS; id++) begin
        if (wave_accept && wave_id_i == WAVE_ID_W'(id)) begin
          mine_q[id] <= 1'b1;
        end else if (wave_done_i && wave_done_id_i == WAVE_ID_W'(id)) begin
          mine_q[id] <= 1'b0;
        end
      end
    end
  end

  // PATH CAPTURE
  logic                                                  capture_live_q;
  logic      [     LANES-1:0][    ADDR_W-1:0]            lane_key;
  logic      [     LANES-1:0][    CODE_W-1:0]            lane_code;
  logic      [     LANES-1:0]                            busy;
  logic      [     LANES-1:0]                            rsp_seen;
  logic                                                  captured;
  logic                                                  root_valid;
  logic      [     LANES-1:0]                            lane_bad;
  logic                                                  path_bad;
  logic                                                  double_bad;
  logic      [   STAGE_W-1:0]                            missing_stage;
  logic      [     PTR_W-1:0]                            missing_ptr;
  logic                                                  missing_root;
  logic      [     LANES-1:0]                            missing_bad;
  logic      [     LANES-1:0][MAX_STAGES-1:0]            pend;
  logic      [     LANES-1:0][MAX_STAGES-1:0][PTR_W-1:0] path_ptr;
  hem_node_t [     LANES-1:0][MAX_STAGES-1:0]            path_node;
  logic                                                  sep_valid;
  logic      [    ADDR_W-1:0]                            sep_addr;
  logic      [    CODE_W-1:0]                            sep_code;
  logic                                                  sep_parent;
  logic                                                  sep_second_valid;
  logic      [    ADDR_W-1:0]                            sep_second_addr;
  logic      [    CODE_W-1:0]                            sep_second_code;
  logic                                                  ahead_ready;
  logic                                                  ahead_go;
  logic      [    ADDR_W-1:0]                            ahead_addr;
  logic      [    CODE_W-1:0]                            ahead_code;
  logic                                                  ahead_second;
  logic                                                  ahead_second_go;
  logic      [    ADDR_W-1:0]                            ahead_second_addr;
  logic      [    CODE_W-1:0]                            ahead_second_code;
  logic      [MAX_STAGES-1:0]                            written_q;  // rewritten by this walk
  logic      [MAX_STAGES-1:0][     PTR_W-1:0]            written_ptr_q;
  logic                                                  probe_accept;
  logic                                                  read_accept;

  assign lane_key[0]  = cursor_addr_q;
  assign lane_code[0] = cursor_code_q;
  assign lane_key[1]  = dual_q ? cursor_addr_q : second_addr_q;
  assign lane_code[1] = dual_q ? cursor_code_q : second_code_q;

  hem_walk_path #(
      .CFG(CFG)
  ) u_path (
      .clk                (clk),
      .rst_n              (rst_n),
      .clear_i            (probe_accept),
      .enable_i           (capture_live_q),
      .wave_i             (probe_id_q),
      .req_i              (req_q),
      .key_i              (lane_key),
      .code_i             (lane_code),
      .dual_i             (dual_q),
      .probed_i           (probed_q),
      .written_i          (written_q),
      .written_ptr_i      (written_ptr_q),
      .tap_root_i         (tap_root_i),
      .tap_node_i         (tap_node_i),
      .probe_rsp_i        (probe_rsp_i),
      .busy_o             (busy),
      .rsp_seen_o         (rsp_seen),
      .captured_o         (captured),
      .root_valid_o       (root_valid),
      .lane_bad_o         (lane_bad),
      .path_bad_o         (path_bad),
      .double_bad_o       (double_bad),
      .missing_stage_o    (missing_stage),
      .missing_ptr_o      (missing_ptr),
      .missing_root_o     (missing_root),
      .missing_bad_o      (missing_bad),
      .pend_o             (pend),
      .ptr_o              (path_ptr),
      .node_o             (path_node),
      .sep_valid_o        (sep_valid),
      .sep_addr_o         (sep_addr),
      .sep_code_o         (sep_code),
      .sep_parent_o       (sep_parent),
      .sep_second_valid_o (sep_second_valid),
      .sep_second_addr_o  (sep_second_addr),
      .sep_second_code_o  (sep_second_code),
      .ahead_ready_o      (ahead_ready),
      .ahead_go_o         (ahead_go),
      .ahead_addr_o       (ahead_addr),
      .ahead_code_o       (ahead_code),
      .ahead_second_o     (ahead_second),
      .ahead_second_go_o  (ahead_second_go),
      .ahead_second_addr_o(ahead_second_addr),
      .ahead_second_code_o(ahead_second_code)
  );

  logic lane_retry;
  logic path_fail;

  assign lane_retry = !dual_q && lane_bad != '0;
  assign path_fail  = dual_q && path_bad && double_bad;

  // JUDGED BATCH
  logic [  LANES-1:0][MAX_STAGES-1:0] pend_q;
  logic                               sep_valid_q;
  logic [ ADDR_W-1:0]                 sep_addr_q;
  logic [ CODE_W-1:0]                 sep_code_q;
  logic                               sep_second_valid_q;
  logic [ ADDR_W-1:0]                 sep_second_addr_q;
  logic [ CODE_W-1:0]                 sep_second_code_q;
  logic [STAGE_W-1:0]                 read_stage_q;
  logic [  PTR_W-1:0]                 read_ptr_q;
  logic                               sep_beyond;

  assign sep_beyond = !sep_valid_q || sep_addr_q > req_q.to;

  // RESUME TABLE
  logic              hint_hit;
  logic              hint_room;
  logic [ADDR_W-1:0] hint_addr;
  logic [CODE_W-1:0] hint_code;
  logic              hint_second_valid;
  logic [ADDR_W-1:0] hint_second_addr;
  logic [CODE_W-1:0] hint_second_code;
  logic              hint_resume;
  logic              second_go;
  logic [CODE_W-1:0] start_code_q;
  logic              hint_store;

  assign hint_store  = state_q == S_NEXT && !sep_beyond && chunk_end && hint_room;
  assign hint_resume = state_q == S_RESUME && hint_hit && hint_addr == req_q.from;
  assign second_go   = sep_second_valid_q && sep_second_addr_q <= req_q.to;

  hem_walk_resume #(
      .CFG(CFG)
  ) u_resume (
      .clk                 (clk),
      .rst_n               (rst_n),
      .lookup_i            (state_q == S_HINT),
      .take_i              (state_q == S_RESUME),
      .vrf_i               (req_q.vrf),
      .family_i            (req_q.family),
      .store_i             (hint_store),
      .store_addr_i        (sep_addr_q),
      .store_code_i        (sep_code_q),
      .store_second_valid_i(second_go),
      .store_second_addr_i (sep_second_addr_q),
      .store_second_code_i (sep_second_code_q),
      .hit_o               (hint_hit),
      .room_o              (hint_room),
      .addr_o              (hint_addr),
      .code_o              (hint_code),
      .second_valid_o      (hint_second_valid),
      .second_addr_o       (hint_second_addr),
      .second_code_o       (hint_second_code)
  );

  // WAVES
  // A batch whose writes are all in its leaves hands them to the leaf buffer
  // and goes on to its next probe.
  logic                                  walk_valid;
  logic                                  walk_soon;
  logic                                  offer_next;
  logic                                  offer_unless_wait;
  logic                                  fast_ready;
  hem_wave_t                             walk_wave;
  logic      [LANES-1:0][MAX_STAGES-1:0] leaf_mask;
  logic                                  leaves_only;
  logic                                  leaf_load;
  logic                                  leaf_capture;
  logic                                  leaf_offer;
  logic                                  leaf_idle;
  logic                                  leaf_accept;
  logic                                  write_accept;
  logic      [LANES-1:0][MAX_STAGES-1:0] picked;
  logic                                  fast;

  always_comb begin
    leaf_mask = '0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      leaf_mask[lane][LEAF_STAGE] = 1'b1;
    end
  end

  assign leaves_only = pend != '0 && (pend & ~leaf_mask) == '0;
  assign leaf_load = fast || (state_q == S_JUDGE && leaf_idle && !lane_retry
      && !(dual_q && path_bad) && root_valid && leaves_only);
  // The leaf words are copied whenever a fast batch is possible, whether or
  // not the chunk ends, because others_wait_i would otherwise drive the
  // enable of every buffered bit. The copy is read only after a load of
  // leaves, which always comes with a copy, and is never taken while leaves
  // are pending.
  assign leaf_capture = fast_ready || (state_q == S_JUDGE && leaf_idle);
  assign leaf_offer = state_q == S_CAPTURE || state_q == S_JUDGE || state_q == S_DRAIN
      || state_q == S_READ_WAIT;

  hem_walk_waves #(
      .CFG(CFG)
  ) u_waves (
      .clk           (clk),
      .rst_n         (rst_n),
      .req_i         (req_q),
      .key_i         (lane_key),
      .code_i        (lane_code),
      .probe_second_i(dual_q || second_valid_q),
      .pend_i        (pend_q),
      .leaf_pend_i   ({pend[1][LEAF_STAGE], pend[0][LEAF_STAGE]}),
      .ptr_i         (path_ptr),
      .node_i        (path_node),
      .read_stage_i  (read_stage_q),
      .read_ptr_i    (read_ptr_q),
      .build_i       (state_q == S_BUILD),
      .leaf_load_i   (leaf_load),
      .leaf_capture_i(leaf_capture),
      .leaf_offer_i  (leaf_offer),
      .probe_i       (state_q == S_PROBE),
      .write_i       (state_q == S_WRITE),
      .read_i        (state_q == S_READ),
      .offer_next_i  (offer_next),
      .valid_o       (walk_valid),
      .soon_o        (walk_soon),
      .ready_i       (wave_ready_i),
      .wave_o        (walk_wave),
      .probe_accept_o(probe_accept),
      .write_accept_o(write_accept),
      .read_accept_o (read_accept),
      .leaf_accept_o (leaf_accept),
      .leaf_idle_o   (leaf_idle),
      .picked_o      (picked)
  );

  assign wave_accept = walk_valid && wave_ready_i;

  assign fast_ready = state_q == S_CAPTURE && captured && ahead_ready && ahead_go && !dual_q
      && lane_bad == '0 && root_valid && (pend & ~leaf_mask) == '0 && leaf_idle;
  assign fast = fast_ready && !chunk_end;

  // OFFER HINT
  // States that offer a wave in the next cycle, as the state machine below
  // moves. The sequencer reads the hint in the cycle before slot 0 and
  // registers its ready from it, so the hint is made from registers only. The
  // top adds two parts: a wave on offer that is not taken stays on offer, and
  // a probe that others_wait_i would stop goes ahead only while no other
  // partition waits.
  assign offer_next = state_q == S_RESUME || state_q == S_BUILD ||
      (state_q == S_JUDGE && leaf_idle && (lane_retry || (!path_fail && dual_q && path_bad))) ||
      (state_q == S_NEXT && !sep_beyond && !(sep_addr_q > req_q.from || hint_room));
  assign offer_unless_wait = !chunk_over && (fast_ready || (state_q == S_NEXT && !sep_beyond));

  // CONTROL
  logic          done_q;
  hem_walk_rsp_t rsp_q;
  logic          finished_q;
  logic          error_q;
  logic          wrote_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q            <= S_IDLE;
      capture_live_q     <= 1'b0;
      dual_q             <= 1'b0;
      second_valid_q     <= 1'b0;
      probed_q           <= '0;
      pend_q             <= '0;
      written_q          <= '0;
      finished_q         <= 1'b0;
      error_q            <= 1'b0;
      wrote_q            <= 1'b0;
      done_q             <= 1'b0;
      sep_valid_q        <= 1'b0;
      sep_second_valid_q <= 1'b0;
    end else begin
      done_q <= 1'b0;
      case (state_q)
        S_IDLE: begin
          if (walk_accept) begin
            state_q        <= S_HINT;
            dual_q         <= 1'b0;
            second_valid_q <= 1'b0;
            written_q      <= '0;
            finished_q     <= 1'b0;
            error_q        <= 1'b0;
            wrote_q        <= 1'b0;
          end
        end
        S_HINT: begin
          state_q <= S_RESUME;
        end
        S_RESUME: begin
          state_q        <= S_PROBE;
          second_valid_q <= hint_resume && hint_second_valid;
        end
        S_PROBE: begin
          if (probe_accept) begin
            state_q        <= S_CAPTURE;
            capture_live_q <= 1'b1;
            probed_q       <= {dual_q || second_valid_q, 1'b1};
          end
        end
        S_CAPTURE: begin
          if (fast) begin
            state_q            <= S_PROBE;
            capture_live_q     <= 1'b0;
            pend_q             <= '0;
            sep_valid_q        <= 1'b1;
            sep_second_valid_q <= ahead_second;
            second_valid_q     <= ahead_second_go;
          end else if (captured) begin
            state_q        <= S_JUDGE;
            capture_live_q <= 1'b0;
          end
        end
        S_JUDGE: begin
          // The leaf writes of the previous batch go first.
          if (leaf_idle) begin
            pend_q             <= pend;
            sep_valid_q        <= sep_valid;
            sep_second_valid_q <= sep_parent && sep_second_valid;
            if (lane_retry) begin
              state_q        <= S_PROBE;
              dual_q         <= 1'b1;
              second_valid_q <= 1'b0;
            end else if (path_fail) begin
              state_q <= S_DRAIN;
              error_q <= 1'b1;
            end else if (dual_q && path_bad) begin
              state_q <= S_READ;
            end else if (!root_valid) begin
              state_q    <= S_DRAIN;
              finished_q <= 1'b1;
            end else if (pend != '0 && !leaves_only) begin
              state_q <= S_BUILD;
            end else begin
              state_q <= S_NEXT;
            end
          end
        end
        S_READ: begin
          if (read_accept) begin
            state_q        <= S_READ_WAIT;
            capture_live_q <= 1'b1;
          end
        end
        S_READ_WAIT: begin
          if (capture_live_q && !mine_q[probe_id_q] && busy == '0) begin
            state_q        <= S_JUDGE;
            capture_live_q <= 1'b0;
          end
        end
        S_BUILD: begin
          state_q <= S_WRITE;
        end
        S_WRITE: begin
          if (write_accept) begin
            pend_q  <= pend_q & ~picked;
            wrote_q <= 1'b1;
            for (int unsigned stage = 0; stage < MAX_STAGES; stage++) begin
              if (picked[0][stage] || picked[1][stage]) begin
                written_q[stage] <= 1'b1;
              end
            end
            state_q <= ((pend_q & ~picked) != '0) ? S_BUILD : S_NEXT;
          end
        end
        S_NEXT: begin
          dual_q <= 1'b0;
          if (sep_beyond) begin
            state_q    <= S_DRAIN;
            finished_q <= 1'b1;
          end else if (chunk_end && (sep_addr_q > req_q.from || hint_room)) begin
            state_q <= S_DRAIN;
          end else begin
            state_q        <= S_PROBE;
            second_valid_q <= second_go;
          end
        end
        // Done once the last write wave is taken. Every later probe and
        // lookup follows its bubble, so none has to wait for it to leave.
        S_DRAIN: begin
          if (leaf_idle) begin
            state_q <= S_IDLE;
            done_q  <= 1'b1;
          end
        end
        default: state_q <= S_IDLE;
      endcase
      if (leaf_accept) begin
        wrote_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (walk_accept) begin
      req_q         <= walk_i;
      cursor_addr_q <= walk_i.from;
      cursor_code_q <= '0;
    end
    if (state_q == S_RESUME) begin
      start_code_q  <= '0;
      second_addr_q <= hint_second_addr;
      second_code_q <= hint_second_code;
      if (hint_resume) begin
        cursor_code_q <= hint_code;
        start_code_q  <= hint_code;
      end
    end
    if (probe_accept || read_accept) begin
      probe_id_q <= wave_id_i;
    end
    if (state_q == S_JUDGE) begin
      read_stage_q <= missing_stage;
      read_ptr_q   <= missing_ptr;
    end
    if (state_q == S_JUDGE) begin
      sep_addr_q        <= sep_addr;
      sep_code_q        <= sep_code;
      sep_second_addr_q <= sep_second_addr;
      sep_second_code_q <= sep_second_code;
    end
    if (write_accept) begin
      for (int unsigned stage = 0; stage < MAX_STAGES; stage++) begin
        if (picked[0][stage]) begin
          written_ptr_q[stage] <= path_ptr[0][stage];
        end else if (picked[1][stage]) begin
          written_ptr_q[stage] <= path_ptr[1][stage];
        end
      end
    end
    if (state_q == S_NEXT && !sep_beyond) begin
      cursor_addr_q <= sep_addr_q;
      cursor_code_q <= sep_code_q;
      second_addr_q <= sep_second_addr_q;
      second_code_q <= sep_second_code_q;
    end
    if (fast) begin
      cursor_addr_q     <= ahead_addr;
      cursor_code_q     <= ahead_code;
      second_addr_q     <= ahead_second_addr;
      second_code_q     <= ahead_second_code;
      sep_addr_q        <= ahead_addr;
      sep_code_q        <= ahead_code;
      sep_second_addr_q <= ahead_second_addr;
      sep_second_code_q <= ahead_second_code;
    end
  end

  // ERROR EVENTS
  // The word that stops the walk is counted for every copy that read it
  // uncorrectable. The taps carry no syndrome, so none is logged.
  localparam int unsigned VRF_IDX_W = (CFG.vrfs > 1) ? $clog2(CFG.vrfs) : 1;

  logic               stop_error;
  logic [CLASS_W-1:0] stop_class;
  logic [CLASS_W-1:0] stop_source;
  logic [  PTR_W-1:0] stop_word;

  assign stop_error = state_q == S_JUDGE && leaf_idle && !lane_retry && path_fail;
  assign stop_class = CLASS_W'(class_of(req_q.family, 32'(missing_stage)));
  assign stop_source = missing_root ? ECC_SRC_ROOT : stop_class;
  assign stop_word = missing_root ? PTR_W'({req_q.family, req_q.vrf[VRF_IDX_W-1:0]}) : missing_ptr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecc_event_o <= '0;
    end else begin
      for (int unsigned copy = 0; copy < LANES; copy++) begin
        ecc_event_o[copy] <= '{
            valid: stop_error && missing_bad[copy],
            ecc: ECC_UNCORRECTABLE,
            source: stop_source,
            word: stop_word,
            granule: '0,
            syndrome: '0
        };
      end
    end
  end

  // RESPONSE
  always_comb begin
    rsp_q = '{
        finished: finished_q,
        wrote: wrote_q,
        error: error_q,
        next_key: (state_q == S_DRAIN || done_q) ? sep_addr_q : cursor_addr_q,
        frames: frames_q
    };
  end

  assign walk_done_o = done_q;
  assign walk_rsp_o  = rsp_q;

  // WAVE OFFER
  // The walk owns the sequencer's wave port from acceptance to its done
  // pulse. The top selects the engine's waves while it does not.
  logic walk_busy;

  assign walk_busy               = state_q != S_IDLE || done_q;
  assign busy_o                  = walk_busy;
  assign wave_valid_o            = walk_valid;
  assign wave_soon_o             = walk_soon;
  assign wave_soon_unless_wait_o = offer_unless_wait;
  assign wave_o                  = walk_wave;

  // ANSWER WAIT
  // A probe is answered, and a read is done, within the lookup latency of its
  // wave. The margin covers the rewrite pipeline and the done report.
  localparam int unsigned ANSWER_CYCLES = lookup_latency(CFG) + CFG.frame_len;
  localparam int unsigned ANSWER_W = $clog2(ANSWER_CYCLES + 1);

  logic [ANSWER_W-1:0] answer_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answer_wait_q <= '0;
    end else if (!capture_live_q) begin
      answer_wait_q <= '0;
    end else if (answer_wait_q != ANSWER_W'(ANSWER_CYCLES)) begin
      answer_wait_q <= answer_wait_q + 1'b1;
    end
  end

  logic unused_ok;
  assign unused_ok = ^{start_code_q, rsp_seen};

  // ASSERTIONS
  // Lint reads the reset in disable iff as a synchronous use of rst_n.
  // verilator lint_off SYNCASYNCNET
`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_valid_i && !walk_ready_o |=> walk_valid_i && $stable(
      walk_i
  ))
  else $error("hem_range_walk: walk request withdrawn or changed before it was accepted");

  // The whole hint, as the top completes it.
  logic soon_whole;

  assign soon_whole = walk_soon || (walk_valid && !wave_ready_i)
      || (offer_unless_wait && !others_wait_i);

  assert property (@(posedge clk) disable iff (!rst_n) walk_busy && !soon_whole |=> !walk_valid)
  else $error("hem_range_walk: wave offered without the hint a cycle before");

  assert property (@(posedge clk) disable iff (!rst_n)
      walk_done_o |-> !walk_valid && leaf_idle && ((pend_q & ~leaf_mask) == '0 || walk_rsp_o.error))
  else $error("hem_range_walk: walk done before its last write wave was taken");

  assert property (@(posedge clk) disable iff (!rst_n)
      walk_done_o && !walk_rsp_o.finished && !walk_rsp_o.error |->
      walk_rsp_o.next_key >= req_q.from)
  else $error("hem_range_walk: chunk ended before its start");

  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == S_NEXT && chunk_end && !sep_beyond && sep_addr_q == req_q.from |->
      hint_store || !hint_room)
  else $error("hem_range_walk: chunk on its start address not kept in the resume table");

  assert property (@(posedge clk) disable iff (!rst_n)
      hint_store && sep_addr_q == req_q.from |-> sep_code_q > start_code_q)
  else $error("hem_range_walk: chunk ended without progress");

  assert property (@(posedge clk) disable iff (!rst_n)
      capture_live_q |-> answer_wait_q != ANSWER_W'(ANSWER_CYCLES))
  else $error("hem_range_walk: probe or read answer not seen in time");

  // An answer that comes after its path was judged clean carries no error.
  logic [    LANES-1:0] early_q;
  logic [WAVE_ID_W-1:0] early_id_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      early_q <= '0;
    end else if (state_q == S_CAPTURE && captured) begin
      early_q    <= probed_q & ~rsp_seen;
      early_id_q <= probe_id_q;
    end else begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        if (probe_rsp_i[lane].valid && probe_rsp_i[lane].wave == early_id_q) begin
          early_q[lane] <= 1'b0;
        end
      end
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_early
    assert property (@(posedge clk) disable iff (!rst_n)
        early_q[lane] && probe_rsp_i[lane].valid && probe_rsp_i[lane].wave == early_id_q |->
        !probe_rsp_i[lane].error)
    else $error("hem_range_walk: error in the answer of a path judged clean");
  end

  assert property (@(posedge clk) disable iff (!rst_n) wave_accept |-> !mine_q[wave_id_i])
  else $error("hem_range_walk: wave id reused while its wave is in flight");
`endif
  // verilator lint_on SYNCASYNCNET

endmodule
