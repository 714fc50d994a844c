// Maintenance sequencer: init writes and the waves of the reserved slot.
module hem_maint_seq
  import hem_pkg::*;
#(
    parameter hem_cfg_t CFG = HEM_CFG_FULL,
    localparam int unsigned SLOT_W = $clog2(CFG.frame_len)
) (
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  logic             [   SLOT_W-1:0]                 slot_i,
    output logic                                             init_done_o,
    input  logic                                             wave_valid_i,
    output logic                                             wave_ready_o,
    input  hem_wave_t                                        wave_i,
    output logic             [WAVE_ID_W-1:0]                 wave_id_o,
    output logic                                             wave_done_o,
    output logic             [WAVE_ID_W-1:0]                 wave_done_id_o,
    input  logic                                             scrub_valid_i,
    output logic                                             scrub_ready_o,
    input  hem_wave_t                                        scrub_wave_i,
    input  logic             [          7:0]                 scrub_period_i,
    output logic                                             scrub_done_o,
    output hem_probe_t       [          1:0]                 probe_o,
    output hem_mnt_root_t                                    mnt_root_o,
    output hem_mnt_default_t                                 mnt_default_o,
    output hem_mnt_node_t    [          1:0][MAX_STAGES-1:0] mnt_node_o,
    output hem_mnt_ovf_t                                     mnt_ovf_o,
    output hem_ovf_probe_t                                   ovf_probe_o
);

  localparam int unsigned OPS = WAVE_WRITES;
  localparam int unsigned DONE = off_stage(CFG.stages);
  localparam int unsigned PHASE_W = $clog2(DONE + 1);
  localparam int unsigned TABLE_WORDS = 2 * CFG.vrfs;  // root and default, both families
  localparam int unsigned FLIGHTS = (DONE + CFG.frame_len - 1) / CFG.frame_len;
  localparam int unsigned FLIGHT_W = FLIGHTS > 1 ? $clog2(FLIGHTS) : 1;
  localparam int unsigned SOURCES = FLIGHTS * OPS;

  function automatic int unsigned init_words();
    int unsigned words;
    words = TABLE_WORDS;
    for (int unsigned stage = 0; stage < CFG.stages; stage++) begin
      for (int unsigned family = 0; family < 2; family++) begin
        if (has_memory(CFG, family[0], stage) && depth(CFG, family[0], stage) > words) begin
          words = depth(CFG, family[0], stage);
        end
      end
    end
    return words;
  endfunction

  localparam int unsigned INIT_WORDS = init_words();
  localparam int unsigned INIT_W = $clog2(INIT_WORDS + 1);

  // Cycle of the wave in which an operation meets its memory.
  function automatic int unsigned op_offset(hem_target_e target, logic [STAGE_W-1:0] stage);
    case (target)
      TGT_ROOT:    return OFF_ROOT;
      TGT_DEFAULT: return off_default(CFG);
      TGT_OVF:     return OFF_OVF;
      default:     return off_stage(int'(stage));
    endcase
  endfunction

  // INIT COUNTER
  logic              init_run_q;
  logic              init_done_q;
  logic [INIT_W-1:0] init_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_run_q   <= 1'b1;
      init_done_q  <= 1'b0;
      init_count_q <= '0;
    end else begin
      init_done_q <= !init_run_q;
      if (init_run_q) begin
        init_count_q <= init_count_q + 1'b1;
        if (init_count_q == INIT_W'(INIT_WORDS - 1)) begin
          init_run_q <= 1'b0;
        end
      end
    end
  end

  assign init_done_o = init_done_q;

  // SOURCE ARBITRATION
  // The engine has slot 0 unless the scrubber goes first: in its guaranteed
  // frame, or with a write-back. The scrubber otherwise fills idle frames.
  // Neither ready depends on its own valid, and the scrubber's ready looks
  // at its wave only, so an offer held over several frames is taken in the
  // first slot 0 in which its source is served.
  logic [7:0] scrub_frame_q;
  logic [7:0] scrub_frame_base;
  logic       guaranteed;
  logic       scrub_writes;
  logic       scrub_first;
  logic       take_slot;
  logic       accept_wave;
  logic       accept_scrub;
  logic       accept;

  always_comb begin
    scrub_writes = 1'b0;
    for (int unsigned i = 0; i < OPS; i++) begin
      scrub_writes |= scrub_wave_i.ops[i].valid && scrub_wave_i.ops[i].op == MNT_WRITE;
    end
  end

  assign take_slot = init_done_q && slot_i == '0;
  assign guaranteed = scrub_period_i != '0 && scrub_frame_q == '0;
  assign scrub_first = guaranteed || scrub_writes;
  assign wave_ready_o = take_slot && !(scrub_first && scrub_valid_i);
  assign scrub_ready_o = take_slot && (scrub_first || !wave_valid_i);
  assign accept_wave = wave_valid_i && wave_ready_o;
  assign accept_scrub = scrub_valid_i && scrub_ready_o;
  assign accept = accept_wave || accept_scrub;

  // A write-back counts as the scrubber's own frame, so the next guaranteed
  // frame is a whole period after it.
  assign scrub_frame_base = (accept_scrub && scrub_writes) ? '0 : scrub_frame_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_frame_q <= '0;
    end else if (take_slot) begin
      scrub_frame_q <= ({1'b0, scrub_frame_base} + 9'd1 >= {1'b0, scrub_period_i}) ? '0
          : scrub_frame_base + 1'b1;
    end
  end

  // WAVE ID
  // Every slot-0 bubble is numbered, whether or not it takes a wave, and the
  // lanes mark their taps with it.
  logic [WAVE_ID_W-1:0] wave_id_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wave_id_q <= '0;
    end else if (slot_i == '0) begin
      wave_id_q <= wave_id_q + 1'b1;
    end
  end

  assign wave_id_o = wave_id_q;

  always_comb begin
    probe_o = wave_i.probe;
    for (int unsigned lane = 0; lane < 2; lane++) begin
      probe_o[lane].valid = wave_i.probe[lane].valid && accept_wave;
      probe_o[lane].wave  = wave_id_q;
    end
  end

  // WAVES IN FLIGHT
  // A wave lasts longer than a frame, so up to FLIGHTS of them overlap. Each
  // entry keeps its own phase and operations and is reused in turn.
  hem_wave_op_t [OPS-1:0] offered_ops;
  logic [FLIGHT_W-1:0] next_entry_q;
  logic [FLIGHTS-1:0] busy_q;
  logic [FLIGHTS-1:0][PHASE_W-1:0] phase_q;
  logic [FLIGHTS-1:0][WAVE_ID_W-1:0] id_q;
  logic [FLIGHTS-1:0] scrub_q;
  logic [FLIGHTS-1:0] ending;

  assign offered_ops = accept_scrub ? scrub_wave_i.ops : wave_i.ops;

  always_comb begin
    for (int unsigned entry = 0; entry < FLIGHTS; entry++) begin
      ending[entry] = busy_q[entry] && phase_q[entry] == PHASE_W'(DONE);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_entry_q <= '0;
      busy_q       <= '0;
      phase_q      <= '0;
      id_q         <= '0;
      scrub_q      <= '0;
    end else begin
      for (int unsigned entry = 0; entry < FLIGHTS; entry++) begin
        if (accept && next_entry_q == FLIGHT_W'(entry)) begin
          busy_q[entry]  <= 1'b1;
          phase_q[entry] <= PHASE_W'(1);
          id_q[entry]    <= wave_id_q;
          scrub_q[entry] <= accept_scrub;
        end else if (busy_q[entry]) begin
          phase_q[entry] <= phase_q[entry] + 1'b1;
          if (ending[entry]) begin
            busy_q[entry] <= 1'b0;
          end
        end
      end
      if (accept) begin
        next_entry_q <= (next_entry_q == FLIGHT_W'(FLIGHTS - 1)) ? '0 : next_entry_q + 1'b1;
      end
    end
  end

  // WAVE DONE
  logic                 done_q;
  logic [WAVE_ID_W-1:0] done_id_q;
  logic                 done_scrub_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q       <= 1'b0;
      done_id_q    <= '0;
      done_scrub_q <= 1'b0;
    end else begin
      done_q       <= 1'b0;
      done_scrub_q <= 1'b0;
      for (int unsigned entry = 0; entry < FLIGHTS; entry++) begin
        if (busy_q[entry] && phase_q[entry] == PHASE_W'(DONE - 1)) begin
          done_q       <= 1'b1;
          done_id_q    <= id_q[entry];
          done_scrub_q <= scrub_q[entry];
        end
      end
    end
  end

  assign wave_done_o = done_q;
  assign wave_done_id_o = done_id_q;
  assign scrub_done_o = done_scrub_q;

  // HELD WAVES
  hem_wave_op_t   [FLIGHTS-1:0][OPS-1:0] held_q;
  hem_ovf_probe_t                        held_ovf_probe_q;

  always_ff @(posedge clk) begin
    for (int unsigned entry = 0; entry < FLIGHTS; entry++) begin
      if (accept && next_entry_q == FLIGHT_W'(entry)) begin
        held_q[entry] <= offered_ops;
      end
    end
    if (accept) begin
      held_ovf_probe_q       <= wave_i.ovf_probe;
      held_ovf_probe_q.valid <= wave_i.ovf_probe.valid && accept_wave;
      held_ovf_probe_q.wave  <= wave_id_q;
    end
  end

  // NEXT CYCLE SCHEDULE
  // Selects for the next cycle are decided one cycle ahead, from the offered
  // wave in its accept cycle and from the held copy afterwards.
  hem_wave_op_t [SOURCES-1:0] source;
  logic [FLIGHTS-1:0][PHASE_W-1:0] next_phase;
  logic [SOURCES-1:0] fire;

  always_comb begin
    for (int unsigned entry = 0; entry < FLIGHTS; entry++) begin
      if (accept && next_entry_q == FLIGHT_W'(entry)) begin
        next_phase[entry] = PHASE_W'(1);
        for (int unsigned i = 0; i < OPS; i++) begin
          source[entry*OPS+i] = offered_ops[i];
          fire[entry*OPS+i] = offered_ops[i].valid &&
              op_offset(offered_ops[i].target, offered_ops[i].stage) == 32'd1;
        end
      end else begin
        next_phase[entry] = phase_q[entry] + 1'b1;
        for (int unsigned i = 0; i < OPS; i++) begin
          source[entry*OPS+i] = held_q[entry][i];
          fire[entry*OPS+i] = busy_q[entry] && held_q[entry][i].valid &&
              op_offset(held_q[entry][i].target, held_q[entry][i].stage) == 32'(next_phase[entry]);
        end
      end
    end
  end

  // PORT CONTROL
  hem_mnt_op_e [1:0][MAX_STAGES-1:0] node_op_d;
  hem_mnt_op_e [1:0][MAX_STAGES-1:0] node_op_q;
  logic [1:0][PTR_W-1:0] node_addr_d;
  logic [1:0][PTR_W-1:0] node_addr_q;
  logic [1:0][SOURCES-1:0] node_sel_d;
  logic [1:0][SOURCES-1:0] node_sel_q;

  hem_mnt_op_e root_op_d;
  hem_mnt_op_e root_op_q;
  logic root_family_d;
  logic root_family_q;
  logic [VRF_W-1:0] root_vrf_d;
  logic [VRF_W-1:0] root_vrf_q;
  logic [SOURCES-1:0] root_sel_d;
  logic [SOURCES-1:0] root_sel_q;

  hem_mnt_op_e default_op_d;
  hem_mnt_op_e default_op_q;
  logic default_family_d;
  logic default_family_q;
  logic [VRF_W-1:0] default_vrf_d;
  logic [VRF_W-1:0] default_vrf_q;
  logic [SOURCES-1:0] default_sel_d;
  logic [SOURCES-1:0] default_sel_q;

  logic ovf_write_d;
  logic ovf_write_q;
  logic [OVF_IDX_W-1:0] ovf_index_d;
  logic [OVF_IDX_W-1:0] ovf_index_q;
  logic [SOURCES-1:0] ovf_sel_d;
  logic [SOURCES-1:0] ovf_sel_q;
  logic ovf_probe_due_d;
  logic ovf_probe_due_q;

  logic table_family_d;
  logic [VRF_W-1:0] table_vrf_d;

  // Root and default table words are numbered {family, vrf}.
  always_comb begin
    table_family_d = 32'(init_count_q) >= CFG.vrfs;
    table_vrf_d = table_family_d ? VRF_W'(32'(init_count_q) - CFG.vrfs) : VRF_W'(init_count_q);
  end

  // Only the newest wave can be at the overflow probe offset.
  assign ovf_probe_due_d = accept_wave && wave_i.ovf_probe.valid && OFF_OVF == 1;

  always_comb begin
    for (int unsigned family = 0; family < 2; family++) begin
      for (int unsigned stage = 0; stage < MAX_STAGES; stage++) begin
        node_op_d[family][stage] = MNT_NONE;
      end
    end
    node_addr_d = '0;
    node_sel_d = '0;
    root_op_d = MNT_NONE;
    root_family_d = 1'b0;
    root_vrf_d = '0;
    root_sel_d = '0;
    default_op_d = MNT_NONE;
    default_family_d = 1'b0;
    default_vrf_d = '0;
    default_sel_d = '0;
    ovf_write_d = 1'b0;
    ovf_index_d = '0;
    ovf_sel_d = '0;

    if (init_run_q) begin
      // INIT WORDS
      // Every memory is written in parallel, each up to its own depth, with
      // an all-zero word: an empty node or an invalid record.
      for (int unsigned family = 0; family < 2; family++) begin
        node_addr_d[family] = PTR_W'(init_count_q);
        for (int unsigned stage = 0; stage < MAX_STAGES; stage++) begin
          if (has_memory(
                  CFG, family[0], stage
              ) && 32'(init_count_q) < depth(
                  CFG, family[0], stage
              )) begin
            node_op_d[family][stage] = MNT_WRITE;
          end
        end
      end
      if (32'(init_count_q) < TABLE_WORDS) begin
        root_op_d        = MNT_WRITE;
        root_family_d    = table_family_d;
        root_vrf_d       = table_vrf_d;
        default_op_d     = MNT_WRITE;
        default_family_d = table_family_d;
        default_vrf_d    = table_vrf_d;
      end
    end else begin
      // WAVE OPERATIONS
      // The offsets of the waves in flight never meet on one port, because
      // the frame length is not a multiple of the stage length.
      for (int unsigned i = 0; i < SOURCES; i++) begin
        if (fire[i]) begin
          case (source[i].target)
            TGT_ROOT: begin
              root_op_d     = source[i].op;
              root_family_d = source[i].family;
              root_vrf_d    = VRF_W'(source[i].addr);
              root_sel_d[i] = 1'b1;
            end
            TGT_DEFAULT: begin
              default_op_d     = source[i].op;
              default_family_d = source[i].family;
              default_vrf_d    = VRF_W'(source[i].addr);
              default_sel_d[i] = 1'b1;
            end
            TGT_OVF: begin
              ovf_write_d  = 1'b1;
              ovf_index_d  = OVF_IDX_W'(source[i].addr);
              ovf_sel_d[i] = 1'b1;
            end
            default: begin
              node_op_d[source[i].family][source[i].stage] = source[i].op;
              node_addr_d[source[i].family] = source[i].addr;
              node_sel_d[source[i].family][i] = 1'b1;
            end
          endcase
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned family = 0; family < 2; family++) begin
        for (int unsigned stage = 0; stage < MAX_STAGES; stage++) begin
          node_op_q[family][stage] <= MNT_NONE;
        end
      end
      node_sel_q      <= '0;
      root_op_q       <= MNT_NONE;
      root_sel_q      <= '0;
      default_op_q    <= MNT_NONE;
      default_sel_q   <= '0;
      ovf_write_q     <= 1'b0;
      ovf_sel_q       <= '0;
      ovf_probe_due_q <= 1'b0;
    end else begin
      node_op_q       <= node_op_d;
      node_sel_q      <= node_sel_d;
      root_op_q       <= root_op_d;
      root_sel_q      <= root_sel_d;
      default_op_q    <= default_op_d;
      default_sel_q   <= default_sel_d;
      ovf_write_q     <= ovf_write_d;
      ovf_sel_q       <= ovf_sel_d;
      ovf_probe_due_q <= ovf_probe_due_d;
    end
  end

  always_ff @(posedge clk) begin
    node_addr_q      <= node_addr_d;
    root_family_q    <= root_family_d;
    root_vrf_q       <= root_vrf_d;
    default_family_q <= default_family_d;
    default_vrf_q    <= default_vrf_d;
    ovf_index_q      <= ovf_index_d;
  end

  // PORT DATA
  // Each port group takes its word from the held operations through a
  // registered one-hot select. An empty select gives the all-zero init word.
  hem_node_t      [1:0] node_data;
  hem_root_t            root_data;
  hem_default_t         default_data;
  hem_ovf_entry_t       ovf_data;

  always_comb begin
    node_data    = '0;
    root_data    = '0;
    default_data = '0;
    ovf_data     = '0;
    for (int unsigned entry = 0; entry < FLIGHTS; entry++) begin
      for (int unsigned i = 0; i < OPS; i++) begin
        for (int unsigned family = 0; family < 2; family++) begin
          node_data[family] |= held_q[entry][i].node & {NODE_W{node_sel_q[family][entry*OPS+i]}};
        end
        root_data |= held_q[entry][i].root & {$bits(hem_root_t) {root_sel_q[entry*OPS+i]}};
        default_data |= held_q[entry][i].dflt & {$bits(hem_default_t) {default_sel_q[entry*OPS+i]}};
        ovf_data |= held_q[entry][i].ovf & {$bits(hem_ovf_entry_t) {ovf_sel_q[entry*OPS+i]}};
      end
    end
  end

  always_comb begin
    for (int unsigned family = 0; family < 2; family++) begin
      for (int unsigned stage = 0; stage < MAX_STAGES; stage++) begin
        mnt_node_o[family][stage] = '{
            op: node_op_q[family][stage],
            addr: node_addr_q[family],
            node: node_data[family]
        };
      end
    end
    mnt_root_o = '{op: root_op_q, family: root_family_q, vrf: root_vrf_q, root: root_data};
    mnt_default_o = '{
        op: default_op_q,
        family: default_family_q,
        vrf: default_vrf_q,
        dflt: default_data
    };
    mnt_ovf_o = '{write: ovf_write_q, index: ovf_index_q, entry: ovf_data};
    ovf_probe_o = held_ovf_probe_q;
    ovf_probe_o.valid = ovf_probe_due_q;
  end

  // A scrubber wave carries no probes.
  logic unused_ok;
  assign unused_ok = ^{scrub_wave_i.probe, scrub_wave_i.ovf_probe};

  // ASSERTIONS
  // The reset in disable iff looks like a synchronous use of rst_n to lint.
  // verilator lint_off SYNCASYNCNET
`ifndef SYNTHESIS
  initial begin
    assert (OFF_ROOT >= 1 && OFF_OVF == 1 && off_stage(0) >= 1)
    else $error("hem_maint_seq: a maintenance slot falls in the accept cycle");
    assert (off_default(CFG) < DONE && OFF_ROOT < DONE && OFF_OVF < DONE)
    else $error("hem_maint_seq: a maintenance slot falls after the wave end");
    assert (INIT_WORDS <= (1 << PTR_W) && CFG.vrfs <= (1 << VRF_W))
    else $error("hem_maint_seq: init words %0d exceed the address width", INIT_WORDS);
    assert (FLIGHTS == 1 || CFG.frame_len % STAGE_CYCLES != 0)
    else $error("hem_maint_seq: waves in flight can meet on one port");
    assert (FLIGHTS < (1 << WAVE_ID_W))
    else $error("hem_maint_seq: wave ids do not tell apart %0d waves in flight", FLIGHTS);
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      wave_valid_i && !wave_ready_o |=> wave_valid_i && $stable(
      wave_i
  ))
  else $error("hem_maint_seq: wave withdrawn or changed before it was accepted");

  assert property (@(posedge clk) disable iff (!rst_n)
      scrub_valid_i && !scrub_ready_o |=> scrub_valid_i && $stable(
      scrub_wave_i.ops
  ))
  else $error("hem_maint_seq: scrubber wave withdrawn or changed before it was accepted");

  assert property (@(posedge clk) disable iff (!rst_n)
      (wave_ready_o || scrub_ready_o) |-> slot_i == '0 && init_done_o)
  else $error("hem_maint_seq: wave ready outside slot 0");

  assert property (@(posedge clk) disable iff (!rst_n) !(accept_wave && accept_scrub))
  else $error("hem_maint_seq: two waves taken in one slot");

  assert property (@(posedge clk) disable iff (!rst_n)
      accept |-> !busy_q[next_entry_q] || ending[next_entry_q])
  else $error("hem_maint_seq: wave taken into an entry still in flight");

  assert property (@(posedge clk) disable iff (!rst_n) accept |-> ##DONE wave_done_o)
  else $error("hem_maint_seq: wave done missing");

  assert property (@(posedge clk) disable iff (!rst_n) accept_scrub |-> ##DONE scrub_done_o)
  else $error("hem_maint_seq: scrubber wave done missing");

  assert property (@(posedge clk) disable iff (!rst_n) scrub_done_o |-> wave_done_o)
  else $error("hem_maint_seq: scrubber done without a wave done");

  assert property (@(posedge clk) disable iff (!rst_n) wave_done_o |=> !wave_done_o)
  else $error("hem_maint_seq: wave done longer than one cycle");

  assert property (@(posedge clk) disable iff (!rst_n) init_done_o |=> init_done_o)
  else $error("hem_maint_seq: init done dropped");

  assert property (@(posedge clk) disable iff (!rst_n) init_done_o |-> !init_run_q)
  else $error("hem_maint_seq: init done while init writes run");

  // One source per port group and cycle.
  always @(posedge clk) begin
    if (rst_n && !init_run_q) begin
      if ($countones(
              root_sel_d
          ) > 1 || $countones(
              default_sel_d
          ) > 1 || $countones(
              ovf_sel_d
          ) > 1 || $countones(
              node_sel_d[0]
          ) > 1 || $countones(
              node_sel_d[1]
          ) > 1) begin
        $error("hem_maint_seq: two wave operations on one port in one cycle");
      end
    end
  end

  // Operations of an accepted wave target distinct, existing memories.
  function automatic logic [5:0] memory_id(hem_target_e target, logic family,
                                           logic [STAGE_W-1:0] stage);
    return (target == TGT_NODE) ? {target, family, stage} : {target, 4'd0};
  endfunction

  always @(posedge clk) begin
    if (rst_n && accept) begin
      for (int unsigned i = 0; i < OPS; i++) begin
        if (offered_ops[i].valid) begin
          for (int unsigned j = i + 1; j < OPS; j++) begin
            if (offered_ops[j].valid && memory_id(
                    offered_ops[i].target, offered_ops[i].family, offered_ops[i].stage
                ) == memory_id(
                    offered_ops[j].target, offered_ops[j].family, offered_ops[j].stage
                )) begin
              $error("hem_maint_seq: wave operations %0d and %0d share a memory", i, j);
            end
          end
          case (offered_ops[i].target)
            TGT_NODE: begin
              if (!has_memory(
                      CFG, offered_ops[i].family, int'(offered_ops[i].stage)
                  ) || 32'(offered_ops[i].addr) >= depth(
                      CFG, offered_ops[i].family, int'(offered_ops[i].stage)
                  ) || !(offered_ops[i].op inside {MNT_READ, MNT_WRITE})) begin
                $error("hem_maint_seq: bad node operation %0d", i);
              end
            end
            TGT_OVF: begin
              if (32'(offered_ops[i].addr) >= CFG.ovf_entries || offered_ops[i].op != MNT_WRITE) begin
                $error("hem_maint_seq: bad overflow operation %0d", i);
              end
            end
            default: begin
              if (32'(offered_ops[i].addr) >= CFG.vrfs
                  || !(offered_ops[i].op inside {MNT_READ, MNT_WRITE})) begin
                $error("hem_maint_seq: bad table operation %0d", i);
              end
            end
          endcase
        end
      end
    end
  end
`endif
  // verilator lint_on SYNCASYNCNET

endmodule
