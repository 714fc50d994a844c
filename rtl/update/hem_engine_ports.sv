// Scheduler, map and allocator ports of the tree engine, with the length of each step.
module hem_engine_ports
  import hem_pkg::*;
#(
    parameter hem_cfg_t CFG = HEM_CFG_FULL,
    localparam int unsigned SLOT_W = $clog2(CFG.frame_len)
) (
    input logic clk,
    input logic rst_n,
    input logic [SLOT_W-1:0] slot_i,
    input logic grant_valid_i,
    output logic grant_ready_o,
    input logic idle_i,  // engine in its idle state
    input logic decide_i,
    input logic admit_i,
    input logic last_admit_i,  // previous cycle in the admit state
    input logic walk_i,
    input logic cpl_i,
    input logic last_cpl_i,  // previous cycle in the completion state
    input logic step_i,
    input logic [PART_W-1:0] part_i,
    input logic [VRF_W-1:0] vrf_i,
    input logic [COOKIE_W-1:0] cookie_i,
    input logic remove_i,
    input hem_status_e status_i,
    input logic [FRAMES_W-1:0] frames_i,  // slot-0 cycles seen before this one
    input logic suspend_i,
    input hem_ctx_t walk_ctx_i,
    input logic delta_i,
    input logic map_faulted_i,
    input hem_status_e decide_status_i,
    input logic written_i,
    input logic walk_launch_i,
    input logic walk_done_i,
    input logic walk_error_i,
    input logic probe_accept_i,
    input logic wave_valid_i,
    input logic wave_ready_i,
    input logic edit_tree_i,
    input logic [CLASS_W-1:0] alloc_class_i,
    input logic [NUM_CLASSES-1:0][2:0] count_i,
    input logic [NUM_CLASSES-1:0][2:0] shadow_i,
    input logic adm_done_i,
    input logic adm_ok_i,
    output hem_vrf_use_t engine_vrf_o,
    output logic cpl_valid_o,
    input logic cpl_ready_i,
    output hem_cpl_req_t cpl_o,
    output logic step_valid_o,
    output hem_step_t step_o,
    output hem_vrf_use_t fault_o,
    output hem_route_delta_t route_delta_o,
    output logic adm_valid_o,
    output hem_adm_req_t adm_o
);

  // SCHEDULER AND MAP PORTS
  // No grant is taken while the engine is held in reset.
  logic awake_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awake_q <= 1'b0;
    end else begin
      awake_q <= 1'b1;
    end
  end

  assign grant_ready_o = awake_q && idle_i;
  assign engine_vrf_o  = '{valid: !idle_i, vrf: vrf_i};

  assign cpl_valid_o   = cpl_i;
  assign cpl_o         = '{partition: part_i, cookie: cookie_i, status: status_i};

  assign step_valid_o  = step_i;

  // Slot-0 cycles from the grant to the step, both ends included. A step
  // that saw none is still charged one frame so that no step runs free.
  logic [FRAMES_W-1:0] frames_total;

  always_comb begin
    frames_total = frames_i;
    if (slot_i == '0 && frames_i != '1) begin
      frames_total = frames_i + 1'b1;
    end
    if (frames_total == '0) begin
      frames_total = FRAMES_W'(1);
    end
  end

  always_comb begin
    step_o           = '0;
    step_o.partition = part_i;
    step_o.frames    = frames_total;
    step_o.finished  = !suspend_i;
    if (suspend_i) begin
      step_o.ctx = walk_ctx_i;
    end
  end

  // STEP LENGTH
  // Probes a step has made, frames in which its offered wave was left for
  // another source, and whether it ran a walk. They bound the frames of a
  // step without a walk.
  localparam int unsigned PROBES_W = 3;

  logic [PROBES_W-1:0] probes_q;
  logic [FRAMES_W-1:0] yielded_q;
  logic                walk_step_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      probes_q    <= '0;
      yielded_q   <= '0;
      walk_step_q <= 1'b0;
    end else if (grant_valid_i && grant_ready_o) begin
      probes_q    <= '0;
      yielded_q   <= '0;
      walk_step_q <= 1'b0;
    end else begin
      if (probe_accept_i && probes_q != '1) begin
        probes_q <= probes_q + 1'b1;
      end
      if (slot_i == '0 && wave_valid_i && !wave_ready_i && yielded_q != '1) begin
        yielded_q <= yielded_q + 1'b1;
      end
      if (walk_launch_i) begin
        walk_step_q <= 1'b1;
      end
    end
  end

  // A word read uncorrectable marks the VRF faulted, whether or not the
  // command had written, and so does any partly applied command. A refusal
  // because of the mark does not mark again.
  logic mark_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_q <= 1'b0;
    end else if (idle_i) begin
      mark_q <= 1'b0;
    end else if (decide_i && !map_faulted_i &&
                 (decide_status_i == ST_ECC_ERROR || (written_i && decide_status_i != ST_SUCCESS))) begin
      mark_q <= 1'b1;
    end else if (walk_i && walk_done_i && walk_error_i) begin
      mark_q <= 1'b1;
    end else if (admit_i && adm_done_i && !adm_ok_i && written_i) begin
      mark_q <= 1'b1;
    end
  end

  assign fault_o = '{valid: cpl_i && !last_cpl_i && mark_q, vrf: vrf_i};

  assign route_delta_o = '{valid: step_valid_o && delta_i, vrf: vrf_i, decrement: remove_i};

  // ALLOCATOR PORTS
  always_comb begin
    adm_o = '0;
    adm_o.partition = part_i;
    if (edit_tree_i) begin
      adm_o.count  = count_i;
      adm_o.shadow = shadow_i;
    end else begin
      adm_o.count[alloc_class_i] = 3'd1;
    end
  end

  // Admission requests are single-cycle pulses, sent on entering their
  // state. The allocator starts a new request in every cycle it sees one.
  assign adm_valid_o = admit_i && !last_admit_i;

  // Kept for the assertions below only.
  logic unused_assertion_state;
  assign unused_assertion_state = ^{probes_q, yielded_q, walk_step_q, cpl_ready_i};

  // ASSERTIONS
  // Lint reads the reset in disable iff as a synchronous use of rst_n.
  // verilator lint_off SYNCASYNCNET
`ifndef SYNTHESIS
  localparam int unsigned STEP_BASE_FRAMES = 4;
  localparam int unsigned PROBE_FRAMES = 36;  // most frames of one pass

  // The specification's bound on a structural step (Partitions).
  assert property (@(posedge clk) disable iff (!rst_n)
      step_valid_o && !walk_step_q |-> 32'(step_o.frames) <=
      STEP_BASE_FRAMES + PROBE_FRAMES * 32'(probes_q) + 32'(yielded_q))
  else
    $error(
        "hem_engine_ports: step of %0d probes held %0d frames, %0d of them yielded",
        probes_q,
        step_o.frames,
        yielded_q
    );

  assert property (@(posedge clk) disable iff (!rst_n) grant_valid_i && grant_ready_o |-> idle_i)
  else $error("hem_engine_ports: grant taken while a command is held");

  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_valid_o && !cpl_ready_i |=> cpl_valid_o && $stable(
      cpl_o
  ))
  else $error("hem_engine_ports: completion changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n) adm_valid_o |=> !adm_valid_o)
  else $error("hem_engine_ports: admission request longer than one cycle");

  assert property (@(posedge clk) disable iff (!rst_n) admit_i && last_admit_i |-> adm_o == $past(
      adm_o
  ))
  else $error("hem_engine_ports: admission request changed while it is decided");
`endif
  // verilator lint_on SYNCASYNCNET

endmodule
