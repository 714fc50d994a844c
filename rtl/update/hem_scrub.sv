// Background scrubber of the level memories, root table and default table.
module hem_scrub
  import hem_pkg::*;
#(
    parameter hem_cfg_t CFG = HEM_CFG_FULL,
    localparam int unsigned SLOT_W = $clog2(CFG.frame_len),
    localparam int unsigned STAT_W = 32
) (
    input  logic                                                  clk,
    input  logic                                                  rst_n,
    input  logic             [   SLOT_W-1:0]                      slot_i,
    input  logic                                                  init_done_i,
    input  logic                                                  enable_i,
    input  logic                                                  clear_i,
    output logic                                                  scrub_valid_o,
    input  logic                                                  scrub_ready_i,
    output hem_wave_t                                             scrub_wave_o,
    input  logic             [WAVE_ID_W-1:0]                      wave_id_i,
    input  logic                                                  scrub_done_i,
    input  logic             [WAVE_ID_W-1:0]                      done_id_i,
    // Probes of the engine's wave are not looked at.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                                                  engine_valid_i,
    input  logic                                                  engine_ready_i,
    input  hem_wave_t                                             engine_wave_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // Taps of stages without a memory are tied off in the lanes.
    /* verilator lint_off UNUSEDSIGNAL */
    input  hem_tap_root_t    [          1:0]                      tap_root_i,
    input  hem_tap_default_t [          1:0]                      tap_default_i,
    input  hem_tap_node_t    [          1:0][1:0][MAX_STAGES-1:0] tap_node_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic             [   STAT_W-1:0]                      corrected_o,
    output logic             [   STAT_W-1:0]                      uncorrectable_o,
    output logic             [   STAT_W-1:0]                      lost_o,
    output logic             [   STAT_W-1:0]                      dropped_o,
    output logic             [   STAT_W-1:0]                      passes_o,
    output logic             [   STAT_W-1:0]                      pass_frames_o,
    output logic             [   STAT_W-1:0]                      log_o,
    output logic                                                  lost_event_o
);

  // MEMORY LIST
  // Memories 0..15 are level memories numbered {family, stage}, 16 is the
  // root table and 17 the default table. A table word is numbered
  // {family, vrf}.
  localparam int unsigned NODE_MEMS = 2 * MAX_STAGES;
  localparam int unsigned MEMS = NODE_MEMS + 2;
  localparam int unsigned MEM_W = $clog2(MEMS);
  localparam logic [MEM_W-1:0] MEM_ROOT = MEM_W'(NODE_MEMS);
  localparam logic [MEM_W-1:0] MEM_DEFAULT = MEM_W'(NODE_MEMS + 1);
  localparam int unsigned VRF_IDX_W = (CFG.vrfs > 1) ? $clog2(CFG.vrfs) : 1;
  localparam int unsigned IDS = 2 ** WAVE_ID_W;

  // Tables cover every value of a memory number, so no index runs past them.
  localparam int unsigned MEM_CODES = 2 ** MEM_W;

  typedef logic [MEM_CODES-1:0][PTR_W-1:0] addr_table_t;
  typedef logic [MEM_CODES-1:0][MEM_W-1:0] mem_table_t;

  function automatic bit mem_used(int unsigned mem);
    if (mem >= MEMS) return 1'b0;
    if (mem >= NODE_MEMS) return 1'b1;
    return has_memory(CFG, mem[STAGE_W], mem % MAX_STAGES);
  endfunction

  function automatic int unsigned mem_words(int unsigned mem);
    if (mem >= NODE_MEMS) return 2 * CFG.vrfs;
    return depth(CFG, mem[STAGE_W], mem % MAX_STAGES);
  endfunction

  function automatic addr_table_t last_table();
    addr_table_t table_out;
    for (int unsigned mem = 0; mem < MEM_CODES; mem++) begin
      table_out[mem] = mem_used(mem) ? PTR_W'(mem_words(mem) - 1) : '0;
    end
    return table_out;
  endfunction

  function automatic mem_table_t next_table();
    mem_table_t  table_out;
    int unsigned next;
    for (int unsigned mem = 0; mem < MEM_CODES; mem++) begin
      next = (mem + 1) % MEMS;
      while (!mem_used(next)) next = (next + 1) % MEMS;
      table_out[mem] = MEM_W'(next);
    end
    return table_out;
  endfunction

  function automatic int unsigned first_mem();
    for (int unsigned mem = 0; mem < MEMS; mem++) begin
      if (mem_used(mem)) return mem;
    end
    return 0;
  endfunction

  localparam addr_table_t MEM_LAST = last_table();
  localparam mem_table_t MEM_NEXT = next_table();
  localparam logic [MEM_W-1:0] MEM_FIRST = MEM_W'(first_mem());

  typedef struct packed {
    logic [MEM_W-1:0] mem;
    logic [PTR_W-1:0] addr;
  } position_t;

  function automatic position_t next_position(position_t position);
    position_t result;
    if (position.addr == MEM_LAST[position.mem]) begin
      result.mem  = MEM_NEXT[position.mem];
      result.addr = '0;
    end else begin
      result.mem  = position.mem;
      result.addr = position.addr + 1'b1;
    end
    return result;
  endfunction

  // Target, family, stage and address of a walk position.
  typedef struct packed {
    hem_target_e        target;
    logic               family;
    logic [STAGE_W-1:0] stage;
    logic [PTR_W-1:0]   addr;
  } place_t;

  function automatic place_t locate(position_t position);
    place_t result;
    if (position.mem < MEM_ROOT) begin
      result.target = TGT_NODE;
      result.family = position.mem[STAGE_W];
      result.stage  = position.mem[STAGE_W-1:0];
      result.addr   = position.addr;
    end else begin
      result.target = (position.mem == MEM_ROOT) ? TGT_ROOT : TGT_DEFAULT;
      result.family = position.addr[VRF_IDX_W];
      result.stage  = '0;
      result.addr   = PTR_W'(position.addr[VRF_IDX_W-1:0]);
    end
    return result;
  endfunction

  function automatic hem_wave_op_t make_op(position_t position, hem_mnt_op_e op);
    hem_wave_op_t result;
    place_t       place;
    place         = locate(position);
    result        = '0;
    result.valid  = 1'b1;
    result.op     = op;
    result.target = place.target;
    result.family = place.family;
    result.stage  = place.stage;
    result.addr   = place.addr;
    return result;
  endfunction

  function automatic logic [STAT_W-1:0] saturate_add(logic [STAT_W-1:0] count, logic [1:0] add);
    logic [STAT_W:0] sum;
    sum = {1'b0, count} + (STAT_W + 1)'(add);
    return sum[STAT_W] ? '1 : sum[STAT_W-1:0];
  endfunction

  // STATE
  position_t                           cursor_q;
  logic         [MEM_W-1:0]            active_mem_q;  // memory of every scrubber read in flight

  logic         [  IDS-1:0]            entry_valid_q;  // read wave in flight
  logic         [  IDS-1:0]            entry_live_q;  // taps still wanted
  logic         [  IDS-1:0]            entry_dirty_q;
  logic         [  IDS-1:0]            entry_last_q;  // last word of the pass
  logic         [  IDS-1:0][PTR_W-1:0] entry_addr_q;

  logic                                capture_q;
  hem_ecc_e     [      1:0]            capture_ecc_q;
  logic         [PTR_W-1:0]            capture_addr_q;
  logic                                capture_dirty_q;
  logic                                capture_last_q;

  logic                                writeback_q;
  logic                                writeback_dirty_q;
  logic         [PTR_W-1:0]            writeback_addr_q;
  hem_node_t    [      1:0]            lane_node_q;  // tapped words of each lane
  hem_root_t    [      1:0]            lane_root_q;
  hem_default_t [      1:0]            lane_default_q;
  hem_node_t                           word_node_q;  // word of the offer
  hem_root_t                           word_root_q;
  hem_default_t                        word_default_q;

  // ENGINE WRITE SNOOP
  // The engine's write ops are matched against the memory being walked in
  // the take cycle and against the words in flight one cycle later.
  typedef struct packed {
    logic             valid;
    logic [PTR_W-1:0] addr;
  } snoop_t;

  snoop_t [WAVE_WRITES-1:0] snoop_d;
  snoop_t [WAVE_WRITES-1:0] snoop_q;

  always_comb begin
    for (int unsigned i = 0; i < WAVE_WRITES; i++) begin
      logic family;
      logic same_mem;
      family = engine_wave_i.ops[i].family;
      case (engine_wave_i.ops[i].target)
        TGT_NODE: same_mem = active_mem_q == MEM_W'({family, engine_wave_i.ops[i].stage});
        TGT_ROOT: same_mem = active_mem_q == MEM_ROOT;
        TGT_DEFAULT: same_mem = active_mem_q == MEM_DEFAULT;
        default: same_mem = 1'b0;
      endcase
      snoop_d[i].valid = engine_valid_i && engine_ready_i && engine_wave_i.ops[i].valid
          && engine_wave_i.ops[i].op == MNT_WRITE && same_mem;
      snoop_d[i].addr = (engine_wave_i.ops[i].target == TGT_NODE) ? engine_wave_i.ops[i].addr
          : PTR_W'({family, engine_wave_i.ops[i].addr[VRF_IDX_W-1:0]});
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snoop_q <= '0;
    end else begin
      snoop_q <= snoop_d;
    end
  end

  // The snooped writes are an argument, so that a continuous assignment
  // follows them.
  function automatic logic written(snoop_t [WAVE_WRITES-1:0] snoop, logic [PTR_W-1:0] addr);
    logic hit;
    hit = 1'b0;
    for (int unsigned i = 0; i < WAVE_WRITES; i++) begin
      hit |= snoop[i].valid && snoop[i].addr == addr;
    end
    return hit;
  endfunction

  // OFFER
  // An offer is registered and stays on the port, unchanged, until the
  // sequencer takes it. The sequencer serves a write-back ahead of the
  // engine, so no engine wave can be taken while one waits and a write-back
  // that is clean when offered is still clean when taken. A write-back is
  // not raised in a slot-0 cycle, whose engine take is seen one cycle later,
  // nor in the cycle before it, in which the sequencer picks the owner of
  // slot 0 from the offers already on its ports.
  logic      offer_q;
  logic      offer_write_q;
  position_t offer_position_q;
  logic      any_entry;
  logic      writeback_clean;
  logic      raise_writeback;
  logic      raise_read;
  logic      take;
  logic      read_take;
  logic      writeback_take;
  logic      writeback_drop;

  assign any_entry = |entry_valid_q;
  assign writeback_clean = !writeback_dirty_q && !written(snoop_q, writeback_addr_q);
  assign raise_writeback = init_done_i && !offer_q && writeback_q && writeback_clean
      && slot_i != SLOT_W'(CFG.frame_len - 1)
      && slot_i != '0;
  assign raise_read = init_done_i && !offer_q && enable_i && !writeback_q && !capture_q
      && (cursor_q.mem == active_mem_q || !any_entry);

  assign scrub_valid_o = offer_q;
  assign take = offer_q && scrub_ready_i;
  assign writeback_take = take && offer_write_q;
  assign read_take = take && !offer_write_q;
  assign writeback_drop = writeback_q && !offer_q && !writeback_clean;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_q          <= 1'b0;
      offer_write_q    <= 1'b0;
      offer_position_q <= '{mem: MEM_FIRST, addr: '0};
    end else if (take) begin
      offer_q <= 1'b0;
    end else if (raise_writeback) begin
      offer_q          <= 1'b1;
      offer_write_q    <= 1'b1;
      offer_position_q <= '{mem: active_mem_q, addr: writeback_addr_q};
    end else if (raise_read) begin
      offer_q          <= 1'b1;
      offer_write_q    <= 1'b0;
      offer_position_q <= cursor_q;
    end
  end

  always_comb begin
    scrub_wave_o              = '0;
    scrub_wave_o.ops[0]       = make_op(offer_position_q, offer_write_q ? MNT_WRITE : MNT_READ);
    scrub_wave_o.ops[0].node  = word_node_q;
    scrub_wave_o.ops[0].root  = word_root_q;
    scrub_wave_o.ops[0].dflt  = word_default_q;
    scrub_wave_o.ops[0].valid = offer_q;
  end

  // TAP SELECT
  // Every read in flight is for the active memory, so its taps arrive ten
  // cycles apart and one mux serves them all.
  logic         [1:0]                tap_valid;
  logic         [1:0][WAVE_ID_W-1:0] tap_wave;
  hem_ecc_e     [1:0]                tap_ecc;
  hem_node_t    [1:0]                tap_node;
  hem_root_t    [1:0]                tap_root;
  hem_default_t [1:0]                tap_default;
  // The pointer of a node tap is read by an assertion only.
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [1:0][    PTR_W-1:0] tap_ptr;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int unsigned lane = 0; lane < 2; lane++) begin
      hem_tap_node_t node_tap;
      node_tap          = tap_node_i[lane][active_mem_q[3]][active_mem_q[STAGE_W-1:0]];
      tap_node[lane]    = node_tap.node;
      tap_ptr[lane]     = node_tap.ptr;
      tap_root[lane]    = tap_root_i[lane].root;
      tap_default[lane] = tap_default_i[lane].dflt;
      if (active_mem_q == MEM_ROOT) begin
        tap_valid[lane] = tap_root_i[lane].valid;
        tap_wave[lane]  = tap_root_i[lane].wave;
        tap_ecc[lane]   = tap_root_i[lane].ecc;
      end else if (active_mem_q == MEM_DEFAULT) begin
        tap_valid[lane] = tap_default_i[lane].valid;
        tap_wave[lane]  = tap_default_i[lane].wave;
        tap_ecc[lane]   = tap_default_i[lane].ecc;
      end else begin
        tap_valid[lane] = node_tap.valid;
        tap_wave[lane]  = node_tap.wave;
        tap_ecc[lane]   = node_tap.ecc;
      end
    end
  end

  logic                 tap_hit;
  logic [WAVE_ID_W-1:0] tap_id;

  assign tap_id  = tap_wave[0];
  assign tap_hit = tap_valid[0] && tap_valid[1] && tap_wave[1] == tap_id && entry_live_q[tap_id];

  // DECISION
  logic       decide_clean;
  logic       decide_lost;
  logic       decide_writeback;
  logic [1:0] corrected_add;
  logic [1:0] uncorrectable_add;

  always_comb begin
    decide_clean = capture_ecc_q[0] == ECC_CLEAN && capture_ecc_q[1] == ECC_CLEAN;
    decide_lost = capture_ecc_q[0] == ECC_UNCORRECTABLE && capture_ecc_q[1] == ECC_UNCORRECTABLE;
    decide_writeback = capture_q && !decide_clean && !decide_lost;
    corrected_add = '0;
    uncorrectable_add = '0;
    if (capture_q) begin
      for (int unsigned lane = 0; lane < 2; lane++) begin
        corrected_add += 2'(capture_ecc_q[lane] == ECC_CORRECTED);
        uncorrectable_add += 2'(capture_ecc_q[lane] == ECC_UNCORRECTABLE);
      end
    end
  end

  // WALK AND ENTRIES
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cursor_q      <= '{mem: MEM_FIRST, addr: '0};
      active_mem_q  <= MEM_FIRST;
      entry_valid_q <= '0;
      entry_live_q  <= '0;
      entry_dirty_q <= '0;
      entry_last_q  <= '0;
      entry_addr_q  <= '0;
    end else begin
      for (int unsigned i = 0; i < IDS; i++) begin
        if (entry_valid_q[i] && written(snoop_q, entry_addr_q[i])) begin
          entry_dirty_q[i] <= 1'b1;
        end
      end

      if (scrub_done_i) begin
        entry_valid_q[done_id_i] <= 1'b0;
        entry_live_q[done_id_i]  <= 1'b0;
      end

      if (raise_read) begin
        cursor_q <= next_position(cursor_q);
      end

      // A read taken while a write-back waits is stale, because the walk
      // goes back to the word after the one being written.
      if (read_take) begin
        entry_valid_q[wave_id_i] <= 1'b1;
        entry_live_q[wave_id_i] <= !writeback_q;
        entry_dirty_q[wave_id_i] <= 1'b0;
        entry_addr_q[wave_id_i] <= offer_position_q.addr;
        entry_last_q[wave_id_i]  <= MEM_NEXT[offer_position_q.mem] == MEM_FIRST
            && offer_position_q.addr == MEM_LAST[offer_position_q.mem];
        active_mem_q <= offer_position_q.mem;
      end

      if (tap_hit) begin
        entry_live_q[tap_id] <= 1'b0;
      end

      // A write-back drops every later read and walks again from the next
      // word, so only one word ever waits to be written.
      if (decide_writeback) begin
        entry_live_q <= '0;
        cursor_q     <= next_position('{mem: active_mem_q, addr: capture_addr_q});
      end
    end
  end

  // CAPTURE AND WRITE-BACK
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_q         <= 1'b0;
      capture_ecc_q     <= {ECC_CLEAN, ECC_CLEAN};
      capture_addr_q    <= '0;
      capture_dirty_q   <= 1'b0;
      capture_last_q    <= 1'b0;
      writeback_q       <= 1'b0;
      writeback_dirty_q <= 1'b0;
      writeback_addr_q  <= '0;
    end else begin
      capture_q <= tap_hit;
      if (tap_hit) begin
        capture_ecc_q   <= tap_ecc;
        capture_addr_q  <= entry_addr_q[tap_id];
        capture_dirty_q <= entry_dirty_q[tap_id] || written(snoop_q, entry_addr_q[tap_id]);
        capture_last_q  <= entry_last_q[tap_id];
      end

      if (decide_writeback) begin
        writeback_q       <= 1'b1;
        writeback_dirty_q <= capture_dirty_q || written(snoop_q, capture_addr_q);
        writeback_addr_q  <= capture_addr_q;
      end else if (writeback_take || writeback_drop) begin
        writeback_q <= 1'b0;
      end else if (writeback_q && written(snoop_q, writeback_addr_q)) begin
        writeback_dirty_q <= 1'b1;
      end
    end
  end

  // LANE WORDS
  // Both lanes' words are registered in every cycle and held from a capture
  // until its write-back leaves. The tap hit and the ECC status arrive late
  // from the ports, so they steer no word bit.
  logic lane_hold;
  logic good_lane;

  assign lane_hold = capture_q || writeback_q;
  assign good_lane = capture_ecc_q[0] == ECC_UNCORRECTABLE;

  always_ff @(posedge clk) begin
    if (!lane_hold) begin
      lane_node_q    <= tap_node;
      lane_root_q    <= tap_root;
      lane_default_q <= tap_default;
    end
  end

  // OFFERED WORD
  // The word on the port is loaded while no offer is up, from the good lane
  // for a write-back and as zero for a read. Only a write-back can be raised
  // while one waits and only a read while none does, so no late raise steers
  // the word bits. The taps of the other tables carry no word in a scrubber
  // read, so only the scrubbed table's word goes out.
  always_ff @(posedge clk) begin
    if (!offer_q) begin
      word_node_q    <= '0;
      word_root_q    <= '0;
      word_default_q <= '0;
      if (writeback_q) begin
        if (active_mem_q == MEM_ROOT) begin
          word_root_q <= lane_root_q[good_lane];
        end else if (active_mem_q == MEM_DEFAULT) begin
          word_default_q <= lane_default_q[good_lane];
        end else begin
          word_node_q <= lane_node_q[good_lane];
        end
      end
    end
  end

  // COUNTS AND LOG
  logic [STAT_W-1:0] corrected_q;
  logic [STAT_W-1:0] uncorrectable_q;
  logic [STAT_W-1:0] lost_q;
  logic [STAT_W-1:0] dropped_q;
  logic [STAT_W-1:0] passes_q;
  logic [STAT_W-1:0] pass_frames_q;
  logic [STAT_W-1:0] frame_count_q;
  logic [STAT_W-1:0] log_q;
  logic [STAT_W-1:0] log_word;
  logic              pass_end;
  logic              frame_start;

  assign pass_end = capture_q && capture_last_q;
  assign frame_start = init_done_i && slot_i == '0;

  // Log format: valid, more, target, family, stage, address.
  always_comb begin
    place_t place;
    place           = locate('{mem: active_mem_q, addr: capture_addr_q});
    log_word        = '0;
    log_word[31]    = 1'b1;
    log_word[25:24] = place.target;
    log_word[23]    = place.family;
    log_word[22:20] = place.stage;
    log_word[16:0]  = 17'(place.addr);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corrected_q     <= '0;
      uncorrectable_q <= '0;
      lost_q          <= '0;
      dropped_q       <= '0;
      passes_q        <= '0;
      pass_frames_q   <= '0;
      frame_count_q   <= '0;
      log_q           <= '0;
      lost_event_o    <= 1'b0;
    end else begin
      corrected_q <= saturate_add(clear_i ? '0 : corrected_q, corrected_add);
      uncorrectable_q <= saturate_add(clear_i ? '0 : uncorrectable_q, uncorrectable_add);
      lost_q <= saturate_add(clear_i ? '0 : lost_q, {1'b0, capture_q && decide_lost});
      dropped_q <= saturate_add(clear_i ? '0 : dropped_q, {1'b0, writeback_drop});
      passes_q <= saturate_add(clear_i ? '0 : passes_q, {1'b0, pass_end});
      lost_event_o <= capture_q && decide_lost;

      if (capture_q && decide_lost) begin
        if (log_q[31] && !clear_i) begin
          log_q[30] <= 1'b1;
        end else begin
          log_q <= log_word;
        end
      end else if (clear_i) begin
        log_q <= '0;
      end

      // A pass ending in a slot-0 cycle counts that frame as its last.
      if (pass_end) begin
        pass_frames_q <= saturate_add(frame_count_q, {1'b0, frame_start});
        frame_count_q <= '0;
      end else if (frame_start) begin
        frame_count_q <= saturate_add(frame_count_q, 2'd1);
      end
    end
  end

  assign corrected_o     = corrected_q;
  assign uncorrectable_o = uncorrectable_q;
  assign lost_o          = lost_q;
  assign dropped_o       = dropped_q;
  assign passes_o        = passes_q;
  assign pass_frames_o   = pass_frames_q;
  assign log_o           = log_q;

  // ASSERTIONS
  // The reset in disable iff looks like a synchronous use of rst_n to lint.
  // verilator lint_off SYNCASYNCNET
`ifndef SYNTHESIS
  initial begin
    assert (CFG.vrfs == (1 << VRF_IDX_W) && VRF_IDX_W + 1 <= PTR_W)
    else $error("hem_scrub: table words need a power-of-two VRF count");
    assert (CFG.frame_len >= 3)
    else $error("hem_scrub: engine writes are compared after the next slot 0");
    assert (IDS > (off_stage(CFG.stages) + CFG.frame_len - 1) / CFG.frame_len)
    else $error("hem_scrub: more waves in flight than wave ids");
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      scrub_valid_o && !scrub_ready_i |=> scrub_valid_o && $stable(
      scrub_wave_o
  ))
  else $error("hem_scrub: offer withdrawn or changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n)
      scrub_valid_o && offer_write_q |-> writeback_q && writeback_clean)
  else $error("hem_scrub: write-back offered after an engine write of its word");

  assert property (@(posedge clk) disable iff (!rst_n) read_take |-> !entry_valid_q[wave_id_i])
  else $error("hem_scrub: wave id %0d reused while its read is in flight", wave_id_i);

  assert property (@(posedge clk) disable iff (!rst_n)
      scrub_done_i && entry_valid_q[done_id_i] |-> !entry_live_q[done_id_i]
      || (tap_hit && tap_id == done_id_i))
  else $error("hem_scrub: read wave %0d finished without its taps", done_id_i);

  assert property (@(posedge clk) disable iff (!rst_n) tap_hit |-> !writeback_q && !capture_q)
  else $error("hem_scrub: tap captured while a word waits for its write-back");

  assert property (@(posedge clk) disable iff (!rst_n) writeback_take |-> !writeback_dirty_q)
  else $error("hem_scrub: dirty write-back taken");

  assert property (@(posedge clk) disable iff (!rst_n)
      read_take && offer_position_q.mem != active_mem_q |-> !any_entry)
  else $error("hem_scrub: memory changed with reads in flight");

  assert property (@(posedge clk) disable iff (!rst_n)
      tap_hit && active_mem_q < MEM_ROOT |-> tap_ptr[0] == entry_addr_q[tap_id]
      && tap_ptr[1] == entry_addr_q[tap_id])
  else $error("hem_scrub: tap shows another word than the one read");

  assert property (@(posedge clk) disable iff (!rst_n) scrub_valid_o |-> !$isunknown(scrub_wave_o))
  else $error("hem_scrub: unknown wave offered");

  // Good replica's word at each capture
  hem_node_t    captured_node_q;
  hem_root_t    captured_root_q;
  hem_default_t captured_default_q;

  always_ff @(posedge clk) begin
    if (tap_hit) begin
      captured_node_q    <= tap_node[tap_ecc[0] == ECC_UNCORRECTABLE];
      captured_root_q    <= tap_root[tap_ecc[0] == ECC_UNCORRECTABLE];
      captured_default_q <= tap_default[tap_ecc[0] == ECC_UNCORRECTABLE];
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      scrub_valid_o && offer_write_q |-> word_root_q == (offer_position_q.mem == MEM_ROOT ?
      captured_root_q : '0) && word_default_q == (offer_position_q.mem == MEM_DEFAULT ?
      captured_default_q : '0) && word_node_q == (offer_position_q.mem < MEM_ROOT ?
      captured_node_q : '0))
  else $error("hem_scrub: write-back offered with another word than its capture");

  assert property (@(posedge clk) disable iff (!rst_n)
      scrub_valid_o && !offer_write_q |-> word_node_q == '0 && word_root_q == '0
      && word_default_q == '0)
  else $error("hem_scrub: read offered with a word");

  logic [WAVE_WRITES-1:0] snoop_valid;

  always_comb begin
    for (int unsigned i = 0; i < WAVE_WRITES; i++) snoop_valid[i] = snoop_q[i].valid;
  end

  assert property (@(posedge clk) disable iff (!rst_n) slot_i == '0 |-> snoop_valid == '0)
  else $error("hem_scrub: engine write compared in slot 0, after the offer");
`endif
  // verilator lint_on SYNCASYNCNET

endmodule
