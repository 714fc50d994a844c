// Offer of the engine's waves, one at a time, and the waves it has in flight.
module hem_wave_issue
  import hem_pkg::*;
#(
    parameter hem_cfg_t CFG = HEM_CFG_FULL,
    parameter int unsigned MAX_WAVES = 3,
    parameter int unsigned FLIGHT_W = 2
) (
    input logic clk,
    input logic rst_n,
    output logic wave_valid_o,
    output logic wave_soon_o,  // a wave is on offer in the next cycle
    input logic wave_ready_i,
    input logic wave_accept_i,
    output hem_wave_t wave_o,
    input logic [WAVE_ID_W-1:0] wave_id_i,
    input logic wave_done_i,
    input logic [WAVE_ID_W-1:0] wave_done_id_i,
    output logic [FLIGHT_W-1:0] flight_o,
    output logic [MAX_WAVES-1:0][WAVE_ID_W-1:0] flight_id_o,  // oldest first
    output logic offer_o,
    output logic want_offer_o,
    output logic tree_pending_o,
    output logic write_last_o,  // the offered wave is the last write the command owes
    input logic probe_i,  // engine in its probe state
    input logic read_i,  // engine in its sibling read or decide state
    input logic read_cancel_i,  // decision goes on without reads
    input logic write_i,  // engine in its write state
    input logic edit_tree_i,
    input logic simple_pending_i,
    input logic [MAX_STAGES-1:0] read_pending_i,
    input logic [MAX_STAGES-1:0] left_pending_i,
    input logic [MAX_STAGES-1:0] right_pending_i,
    input logic new_root_pending_i,
    input logic link_pending_i,
    input logic default_i,
    input logic overflow_i,
    input logic remove_i,
    input logic [VRF_W-1:0] vrf_i,
    input logic family_i,
    input logic [LEN_W-1:0] len_i,
    input logic [NH_W-1:0] next_hop_i,
    input logic [ADDR_W-1:0] start_i,
    input logic [ADDR_W-1:0] bound_i,
    input logic bound_valid_i,
    input logic [KEY_W-1:0] ovf_prefix_i,
    input logic write_node_i,
    input logic write_root_i,
    input logic root_valid_i,
    input logic write_default_i,
    input logic write_ovf_i,
    input logic [PTR_W-1:0] node_ptr_i,
    input hem_node_t node_i,
    input logic [OVF_IDX_W-1:0] ovf_index_i,
    input logic [MAX_STAGES-1:0][PTR_W-1:0] read_ptr_i,
    input logic link_root_i,  // link through the root table
    input logic inner_pending_i,  // goes with the link
    input logic inner_alone_i,  // goes first, in a wave of its own
    input logic [STAGE_W-1:0] inner_stage_i,
    input logic [PTR_W-1:0] inner_ptr_i,
    input hem_node_t inner_node_i,
    input hem_node_t [MAX_STAGES-1:0] left_node_i,
    input hem_node_t [MAX_STAGES-1:0] right_node_i,
    input logic [MAX_STAGES-1:0][PTR_W-1:0] left_ptr_i,
    input logic [MAX_STAGES-1:0][PTR_W-1:0] right_ptr_i,
    input logic [STAGE_W-1:0] top_stage_i,  // node rewritten in place
    input logic [PTR_W-1:0] top_ptr_i,
    input hem_node_t new_root_i,
    input logic [STAGE_W-1:0] new_root_stage_i,
    input logic [PTR_W-1:0] new_root_ptr_i,
    input logic [STAGE_W-1:0] root_link_stage_i,
    input logic [PTR_W-1:0] root_link_ptr_i,
    output logic [MAX_STAGES-1:0] read_pick_o,  // picks of the offered wave
    output logic [MAX_STAGES-1:0] left_pick_o,
    output logic [MAX_STAGES-1:0] right_pick_o,
    output logic new_root_pick_o,
    output logic link_pick_o,
    output logic inner_pick_o
);

  // WAVES IN FLIGHT
  // Waves leave in the order they were taken, so a done names the oldest of
  // ours or a wave of another source.
  logic                                wave_retire;
  logic [ FLIGHT_W-1:0]                flight_q;
  logic [MAX_WAVES-1:0][WAVE_ID_W-1:0] flight_id_q;

  assign wave_retire = wave_done_i && flight_q != '0 && wave_done_id_i == flight_id_q[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_q <= '0;
    end else begin
      flight_q <= flight_q + FLIGHT_W'(wave_accept_i) - FLIGHT_W'(wave_retire);
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned i = 0; i < MAX_WAVES; i++) begin
      logic [WAVE_ID_W-1:0] id;
      id = (wave_retire && i + 1 < MAX_WAVES) ? flight_id_q[i+1] : flight_id_q[i];
      if (wave_accept_i && FLIGHT_W'(i) == flight_q - FLIGHT_W'(wave_retire)) begin
        id = wave_id_i;
      end
      flight_id_q[i] <= id;
    end
  end

  // WAVES
  logic                       tree_pending;
  logic                       want_offer;
  logic                       offer_q;
  hem_wave_t                  wave_build;
  hem_wave_t                  wave_q;
  logic      [MAX_STAGES-1:0] left_pick;
  logic      [MAX_STAGES-1:0] right_pick;
  logic                       new_root_pick;
  logic                       link_pick;
  logic      [MAX_STAGES-1:0] read_pick;
  logic                       inner_pick;
  logic      [MAX_STAGES-1:0] read_pick_q;
  logic      [MAX_STAGES-1:0] left_pick_q;
  logic      [MAX_STAGES-1:0] right_pick_q;
  logic                       new_root_pick_q;
  logic                       link_pick_q;
  logic                       inner_pick_q;

  assign tree_pending = left_pending_i != '0 || right_pending_i != '0 || new_root_pending_i ||
      link_pending_i;
  // LAST WRITE
  // The picks travel with the offered wave, so what stays pending after it
  // is known while it is on offer.
  logic tree_rest;

  assign tree_rest = (left_pending_i & ~left_pick_q) != '0 ||
      (right_pending_i & ~right_pick_q) != '0 || (new_root_pending_i && !new_root_pick_q) ||
      (link_pending_i && !link_pick_q);
  assign write_last_o = offer_q && write_i && (edit_tree_i ? !tree_rest : simple_pending_i);

  assign want_offer = 32'(flight_q) < MAX_WAVES && (probe_i ||
      (read_i && read_pending_i != '0) ||
      (write_i && (edit_tree_i ? tree_pending : simple_pending_i)));

  hem_wave_build #(
      .CFG(CFG)
  ) u_wave_build (
      .clk               (clk),
      .rst_n             (rst_n),
      .probe_i           (probe_i),
      .default_i         (default_i),
      .overflow_i        (overflow_i),
      .remove_i          (remove_i),
      .vrf_i             (vrf_i),
      .family_i          (family_i),
      .len_i             (len_i),
      .next_hop_i        (next_hop_i),
      .start_i           (start_i),
      .bound_i           (bound_i),
      .bound_valid_i     (bound_valid_i),
      .ovf_prefix_i      (ovf_prefix_i),
      .write_node_i      (write_node_i),
      .write_root_i      (write_root_i),
      .root_valid_i      (root_valid_i),
      .write_default_i   (write_default_i),
      .write_ovf_i       (write_ovf_i),
      .node_ptr_i        (node_ptr_i),
      .node_i            (node_i),
      .ovf_index_i       (ovf_index_i),
      .read_i            (read_i),
      .read_pending_i    (read_pending_i),
      .read_ptr_i        (read_ptr_i),
      .read_pick_o       (read_pick),
      .tree_i            (write_i && edit_tree_i),
      .left_pending_i    (left_pending_i),
      .right_pending_i   (right_pending_i),
      .new_root_pending_i(new_root_pending_i),
      .link_pending_i    (link_pending_i),
      .link_root_i       (link_root_i),
      .inner_pending_i   (inner_pending_i),
      .inner_alone_i     (inner_alone_i),
      .inner_stage_i     (inner_stage_i),
      .inner_ptr_i       (inner_ptr_i),
      .inner_node_i      (inner_node_i),
      .inner_pick_o      (inner_pick),
      .left_node_i       (left_node_i),
      .right_node_i      (right_node_i),
      .left_ptr_i        (left_ptr_i),
      .right_ptr_i       (right_ptr_i),
      .top_stage_i       (top_stage_i),
      .top_ptr_i         (top_ptr_i),
      .new_root_i        (new_root_i),
      .new_root_stage_i  (new_root_stage_i),
      .new_root_ptr_i    (new_root_ptr_i),
      .root_link_stage_i (root_link_stage_i),
      .root_link_ptr_i   (root_link_ptr_i),
      .left_pick_o       (left_pick),
      .right_pick_o      (right_pick),
      .new_root_pick_o   (new_root_pick),
      .link_pick_o       (link_pick),
      .wave_o            (wave_build)
  );

  // The wave is registered, so it is offered from the cycle after the
  // state it was built from, and never in the cycle after an accept.
  // The first read wave is built in the decision from the registered reads,
  // and a decision without reads only cancels its offer. This keeps the
  // decision logic and the plan off the wave register.
  logic offer_d;

  assign offer_d = want_offer && !wave_accept_i && !read_cancel_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_q <= 1'b0;
    end else begin
      offer_q <= offer_d;
    end
  end

  always_ff @(posedge clk) begin
    wave_q          <= wave_build;
    read_pick_q     <= read_pick;
    left_pick_q     <= left_pick;
    right_pick_q    <= right_pick;
    new_root_pick_q <= new_root_pick;
    link_pick_q     <= link_pick;
    inner_pick_q    <= inner_pick;
  end

  // The hint leaves out the accept, which the sequencer gives only in slot
  // 0, while it reads the hint only in the last slot of the frame, so no
  // path runs from the ready input to the hint. It also leaves out the
  // decision's cancel of its first read wave, so that the decision logic
  // stays off the port. A cancel in slot 9 then costs the scrubber that
  // frame, which the handshake allows for a hint.
  assign wave_valid_o    = offer_q;
  assign wave_soon_o     = want_offer;
  assign wave_o          = wave_q;

  assign flight_o        = flight_q;
  assign flight_id_o     = flight_id_q;
  assign offer_o         = offer_q;
  assign want_offer_o    = want_offer;
  assign tree_pending_o  = tree_pending;
  assign read_pick_o     = read_pick_q;
  assign left_pick_o     = left_pick_q;
  assign right_pick_o    = right_pick_q;
  assign new_root_pick_o = new_root_pick_q;
  assign link_pick_o     = link_pick_q;
  assign inner_pick_o    = inner_pick_q;

  // Kept for the assertions below only.
  logic unused_assertion_state;
  assign unused_assertion_state = wave_ready_i;

  // ASSERTIONS
  // Lint reads the reset in disable iff as a synchronous use of rst_n.
  // verilator lint_off SYNCASYNCNET
`ifndef SYNTHESIS
  // The checks read only the fields they judge.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic bit node_sorted(hem_node_t node);
    for (int unsigned i = 1; i < MAX_ENTRIES; i++) begin
      if (COUNT_W'(i) < node.count &&
          {node.entries[i-1].addr, node.entries[i-1].code} >=
          {node.entries[i].addr, node.entries[i].code}) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic bit ops_disjoint(hem_wave_t wave);
    for (int unsigned a = 0; a < WAVE_WRITES; a++) begin
      for (int unsigned b = a + 1; b < WAVE_WRITES; b++) begin
        if (wave.ops[a].valid && wave.ops[b].valid && wave.ops[a].target == wave.ops[b].target &&
            (wave.ops[a].target != TGT_NODE ||
             (wave.ops[a].family == wave.ops[b].family && wave.ops[a].stage == wave.ops[b].stage)))
        begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  function automatic bit node_writes_ok(hem_wave_t wave);
    for (int unsigned a = 0; a < WAVE_WRITES; a++) begin
      if (wave.ops[a].valid && wave.ops[a].target == TGT_NODE && wave.ops[a].op == MNT_WRITE &&
          (!node_sorted(
              wave.ops[a].node
          ) || 32'(wave.ops[a].node.count) > max_entries(
              CFG, wave.ops[a].family
          ))) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic bit root_writes_ok(hem_wave_t wave);
    for (int unsigned a = 0; a < WAVE_WRITES; a++) begin
      if (wave.ops[a].valid && wave.ops[a].target == TGT_ROOT && wave.ops[a].root.valid &&
          (!has_memory(
              CFG, wave.ops[a].family, 32'(wave.ops[a].root.stage)
          ) || 32'(wave.ops[a].root.ptr) >= depth(
              CFG, wave.ops[a].family, 32'(wave.ops[a].root.stage)
          ))) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  assert property (@(posedge clk) disable iff (!rst_n) 32'(flight_q) <= MAX_WAVES)
  else $error("hem_wave_issue: %0d waves in flight", flight_q);

  assert property (@(posedge clk) disable iff (!rst_n) wave_valid_o |-> 32'(flight_q) < MAX_WAVES)
  else $error("hem_wave_issue: wave offered with three in flight");

  assert property (@(posedge clk) disable iff (!rst_n)
      wave_valid_o && !wave_ready_i |=> wave_valid_o && $stable(
      wave_o
  ))
  else $error("hem_wave_issue: wave changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n) read_cancel_i |-> read_i && !probe_i && !write_i)
  else $error("hem_wave_issue: read wave cancelled outside the decision");

  assert property (@(posedge clk) disable iff (!rst_n) wave_valid_o |-> ops_disjoint(wave_o))
  else $error("hem_wave_issue: two operations on one memory in a wave");

  assert property (@(posedge clk) disable iff (!rst_n) wave_valid_o |-> node_writes_ok(wave_o))
  else $error("hem_wave_issue: node write unsorted or over full");

  assert property (@(posedge clk) disable iff (!rst_n) wave_valid_o |-> root_writes_ok(wave_o))
  else $error("hem_wave_issue: root write outside the root stage's memory");
`endif
  // verilator lint_on SYNCASYNCNET

endmodule
