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
    input  logic                                             wave_soon_i,     // offers next cycle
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
  // Both readies are registered, so the owner of slot 0 is picked in the
  // last cycle of the frame from the offers on the ports then. The engine
  // side also tells whether it offers in the next cycle, so an engine wave
  // raised in slot 0 still keeps an idle frame from the scrubber. The two
  // readies are never high together, whatever that hint says.
  logic [7:0] scrub_frame_q;
  logic [7:0] scrub_frame_base;
  logic       guaranteed;
  logic       scrub_writes;
  logic       scrub_first;
  logic       scrub_claim;
  logic       slot_last;
  logic       take_slot;
  logic       wave_ready_q;
  logic       scrub_ready_q;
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
  assign slot_last = !init_run_q && slot_i == SLOT_W'(CFG.frame_len - 1);
  assign guaranteed = scrub_period_i != '0 && scrub_frame_q == '0;
  assign scrub_first = guaranteed || scrub_writes;
  assign scrub_claim = scrub_valid_i && (scrub_first || !(wave_valid_i || wave_soon_i));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wave_ready_q  <= 1'b0;
      scrub_ready_q <= 1'b0;
    end else begin
      wave_ready_q  <= slot_last && !scrub_claim;
      scrub_ready_q <= slot_last && scrub_claim;
    end
  end

  assign wave_ready_o = wave_ready_q;
  assign scrub_ready_o = scrub_ready_q;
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

  // MEMORY PORTS
  hem_maint_ports #(
      .CFG    (CFG),
      .FLIGHTS(FLIGHTS),
      .PHASE_W(PHASE_W),
      .INIT_W (INIT_W)
  ) u_ports (
      .clk          (clk),
      .rst_n        (rst_n),
      .init_run_i   (init_run_q),
      .init_count_i (init_count_q),
      .accept_i     (accept),
      .accept_wave_i(accept_wave),
      .next_entry_i (next_entry_q),
      .offered_ops_i(offered_ops),
      .ovf_probe_i  (wave_i.ovf_probe),
      .wave_id_i    (wave_id_q),
      .busy_i       (busy_q),
      .phase_i      (phase_q),
      .mnt_root_o   (mnt_root_o),
      .mnt_default_o(mnt_default_o),
      .mnt_node_o   (mnt_node_o),
      .mnt_ovf_o    (mnt_ovf_o),
      .ovf_probe_o  (ovf_probe_o)
  );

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

  assert property (@(posedge clk) disable iff (!rst_n) !(wave_ready_o && scrub_ready_o))
  else $error("hem_maint_seq: both sources ready in one slot");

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

  // Operations of an accepted wave target distinct, existing memories.
  localparam int unsigned MEMORY_ID_W = $bits(hem_target_e) + 1 + STAGE_W;

  function automatic logic [MEMORY_ID_W-1:0] memory_id(hem_target_e target, logic family,
                                                       logic [STAGE_W-1:0] stage);
    return (target == TGT_NODE) ? {target, family, stage} : {target, 1'b0, STAGE_W'(0)};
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
