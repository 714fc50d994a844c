// Assertions of the tree update engine, bound to it in simulation.
module hem_tree_engine_check
  import hem_pkg::*;
#(
    parameter hem_cfg_t    CFG      = HEM_CFG_FULL,
    parameter int unsigned FLIGHT_W = 2,
    localparam int unsigned SLOT_W = $clog2(CFG.frame_len)
) (
    input logic                                         clk,
    input logic                                         rst_n,
    input logic        [    SLOT_W-1:0]                 slot_i,
    input logic        [    SLOT_W-1:0]                 slot,
    input logic                                         step_valid_o,
    input logic                                         step_finished,
    input logic                                         walk_valid_o,
    input logic                                         wave_valid_o,
    input hem_wave_t                                    wave_o,
    input logic                                         free_valid_o,
    input logic                                         cpl_valid_o,
    input logic                                         in_decide,
    input logic                                         in_judge,
    input logic                                         in_build,
    input logic                                         in_write,
    input logic                                         in_free,
    input logic                                         in_walk,
    input logic                                         in_cpl,
    input logic                                         tree_cmd,
    input logic                                         family,
    input logic                                         cmd_default,
    input logic                                         cmd_overflow,
    input logic                                         map_ok,
    input logic                                         map_faulted,
    input logic                                         root_valid,
    input logic        [   STAGE_W-1:0]                 root_stage,
    input logic        [           1:0][MAX_STAGES-1:0] path_seen,
    input logic        [MAX_STAGES-1:0][     PTR_W-1:0] path_ptr,
    input logic        [           1:0]                 rsp_error,
    input logic                                         sibling_held,
    input logic                                         default_seen,
    input logic                                         default_error,
    input logic                                         ovf_seen,
    input logic                                         edit_done,
    input logic                                         plan_valid,
    input logic                                         plan_root_split,
    input hem_status_e                                  decide_status,
    input logic                                         decide_edit,
    input logic                                         cpl_taken,
    input logic        [MAX_STAGES-1:0]                 split,
    input logic                                         root_split,
    input logic        [MAX_STAGES-1:0]                 borrow,
    input logic        [MAX_STAGES-1:0]                 merge,
    input logic                                         edit_tree,
    input logic        [MAX_STAGES-1:0]                 read_pending,
    input logic        [  FLIGHT_W-1:0]                 flight,
    input logic                                         offer,
    input logic                                         simple_pending,
    input logic                                         tree_pending,
    input logic                                         write_taken,
    input logic                                         walk_busy,
    input logic                                         walk_done,
    input logic                                         walk_error,
    input logic                                         walk_finished,
    input logic                                         build_start,
    input logic                                         build_insert,
    input logic        [   STAGE_W-1:0]                 build_stage,
    input logic                                         build_split,
    input logic                                         build_join,
    input logic                                         build_at_root,
    input logic                                         build_done,
    input logic                                         split_done,
    input logic                                         split_fits,
    input logic        [MAX_STAGES-1:0]                 free_split
);

  localparam int unsigned LEAF_STAGE = CFG.stages - 1;

`ifndef SYNTHESIS
  // HELPERS
  // The checks read only the fields they judge.
  /* verilator lint_off UNUSEDSIGNAL */
  // A non-root node written by a tree wave holds at least the minimum fill.
  function automatic bit fill_ok(hem_wave_t wave, logic [STAGE_W-1:0] old_root_stage,
                                 logic root_grew);
    for (int unsigned a = 0; a < WAVE_WRITES; a++) begin
      if (wave.ops[a].valid && wave.ops[a].target == TGT_NODE &&
          wave.ops[a].stage != (root_grew ? old_root_stage - 1'b1 : old_root_stage) &&
          32'(wave.ops[a].node.count) < min_entries(
              CFG, wave.ops[a].family
          )) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Words the command hands to deferred free, written by one of its waves.
  function automatic bit writes_freed(hem_wave_t wave, logic [MAX_STAGES-1:0] freed,
                                      logic [MAX_STAGES-1:0][PTR_W-1:0] ptr);
    for (int unsigned a = 0; a < WAVE_WRITES; a++) begin
      if (wave.ops[a].valid && wave.ops[a].target == TGT_NODE &&
          freed[wave.ops[a].stage] && wave.ops[a].addr == ptr[wave.ops[a].stage]) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ASSERTIONS
  // Lint reads the reset in disable iff as a synchronous use of rst_n.
  // verilator lint_off SYNCASYNCNET
  assert property (@(posedge clk) disable iff (!rst_n) step_valid_o |-> cpl_taken == step_finished)
  else $error("hem_tree_engine: step and completion disagree");

  // Waves of the engine may still be in the pipeline when the walk starts,
  // because its first probe follows their bubbles.
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_valid_o |-> !offer && !simple_pending && !tree_pending)
  else $error("hem_tree_engine: walk offered before every write wave of the engine was taken");

  assert property (@(posedge clk) disable iff (!rst_n) wave_valid_o |-> !walk_busy)
  else $error("hem_tree_engine: wave offered while a walk runs");

  assert property (@(posedge clk) disable iff (!rst_n)
      in_walk && walk_done && !walk_error |-> walk_finished || !cpl_taken)
  else $error("hem_tree_engine: walk after the completion");

  assert property (@(posedge clk) disable iff (!rst_n)
      wave_valid_o && in_write && edit_tree |-> fill_ok(
      wave_o, root_stage, root_split
  ))
  else $error("hem_tree_engine: non-root node written below the minimum fill");

  // Split words are popped fresh, so no wave of the command writes a word it
  // is about to free, and none is offered once frees are handed over.
  assert property (@(posedge clk) disable iff (!rst_n) wave_valid_o && in_write |-> !writes_freed(
      wave_o, free_split, path_ptr
  ))
  else $error("hem_tree_engine: wave writes a word that goes to deferred free");

  // The registered slot follows the frame counter.
  assert property (@(posedge clk) disable iff (!rst_n) slot == slot_i)
  else $error("hem_tree_engine: registered slot %0d, frame slot %0d", slot, slot_i);

  // A word goes to deferred free, and the completion out, no earlier than
  // the cycle after the last write wave is taken, and never while a wave of
  // the command waits on offer or is still to be built.
  assert property (@(posedge clk) disable iff (!rst_n)
      free_valid_o |-> in_free && !offer && !simple_pending && !tree_pending)
  else $error("hem_tree_engine: word freed before the last write wave was taken");

  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_valid_o |-> in_cpl && !offer && !simple_pending && !tree_pending && !walk_busy)
  else $error("hem_tree_engine: completion before the last write wave was taken");

  assert property (@(posedge clk) disable iff (!rst_n)
      write_taken |=> !simple_pending && !tree_pending)
  else $error("hem_tree_engine: write wave owed after the last one was taken");

  // The cascade splits exactly the nodes that admission paid for.
  assert property (@(posedge clk) disable iff (!rst_n)
      build_split && split_done |-> split_fits == !split[build_stage])
  else $error("hem_tree_engine: split at stage %0d not in the plan", build_stage);

  assert property (@(posedge clk) disable iff (!rst_n)
      build_done && build_split |-> (build_at_root && !split_fits) == root_split)
  else $error("hem_tree_engine: root split not in the plan");

  assert property (@(posedge clk) disable iff (!rst_n)
      in_build && build_start && build_insert |-> 32'(build_stage) < LEAF_STAGE
      && path_seen[0][build_stage] && build_stage >= root_stage)
  else $error("hem_tree_engine: cascade left the captured path");

  assert property (@(posedge clk) disable iff (!rst_n)
      in_decide && decide_status == ST_SUCCESS && decide_edit && root_split == 1'b0
      && plan_root_split |-> 32'(root_stage) > first_stage(
      CFG, family
  ))
  else $error("hem_tree_engine: root split planned at the top level");

  assert property (@(posedge clk) disable iff (!rst_n)
      build_join && build_start |-> (borrow[build_stage] || merge[build_stage])
      && build_stage > root_stage)
  else $error("hem_tree_engine: merge cascade at stage %0d not in the plan", build_stage);

  assert property (@(posedge clk) disable iff (!rst_n)
      in_judge |-> read_pending == '0 && flight == '0)
  else $error("hem_tree_engine: merge judged before its siblings were read");

  assert property (@(posedge clk) disable iff (!rst_n) in_decide |-> plan_valid)
  else $error("hem_tree_engine: decision without its plan");

  assert property (@(posedge clk) disable iff (!rst_n) in_decide && tree_cmd |-> edit_done)
  else $error("hem_tree_engine: decision before the leaf edit is done");

  assert property (@(posedge clk) disable iff (!rst_n)
      in_decide && tree_cmd && map_ok && !map_faulted && root_valid &&
      rsp_error == '0
      |-> path_seen[0][LEAF_STAGE] && (path_seen[1][LEAF_STAGE] || sibling_held))
  else $error("hem_tree_engine: probe of a valid root returned no leaf");

  assert property (@(posedge clk) disable iff (!rst_n)
      in_decide && map_ok |->
      (!cmd_default || default_seen || default_error) &&
      (cmd_default || !cmd_overflow || ovf_seen))
  else $error("hem_tree_engine: probe wave ended without its answer");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule

// The engine's states reach the checker as flags, so it needs no copy of
// their encoding.
bind hem_tree_engine hem_tree_engine_check #(
    .CFG     (CFG),
    .FLIGHT_W(FLIGHT_W)
) u_check (
    .clk            (clk),
    .rst_n          (rst_n),
    .slot_i         (slot_i),
    .slot           (slot_q),
    .step_valid_o   (step_valid_o),
    .step_finished  (step_o.finished),
    .walk_valid_o   (walk_valid_o),
    .wave_valid_o   (wave_valid_o),
    .wave_o         (wave_o),
    .free_valid_o   (free_valid_o),
    .cpl_valid_o    (cpl_valid_o),
    .in_decide      (state_q == S_DECIDE),
    .in_judge       (state_q == S_JUDGE),
    .in_build       (state_q == S_BUILD),
    .in_write       (state_q == S_WRITE),
    .in_free        (state_q == S_FREE),
    .in_walk        (state_q == S_WALK),
    .in_cpl         (state_q == S_CPL),
    .tree_cmd       (tree_cmd),
    .family         (family),
    .cmd_default    (cmd_default),
    .cmd_overflow   (cmd_overflow),
    .map_ok         (map_ok),
    .map_faulted    (map_faulted),
    .root_valid     (root_valid),
    .root_stage     (root_stage),
    .path_seen      (path_seen),
    .path_ptr       (path_ptr[0]),
    .rsp_error      ({rsp[1].error, rsp[0].error}),
    .sibling_held   (sibling_held),
    .default_seen   (default_seen),
    .default_error  (default_error),
    .ovf_seen       (ovf_seen),
    .edit_done      (edit_done),
    .plan_valid     (plan_valid),
    .plan_root_split(plan_root_split),
    .decide_status  (decide_status),
    .decide_edit    (decide_edit),
    .cpl_taken      (cpl_taken),
    .split          (split),
    .root_split     (root_split),
    .borrow         (borrow),
    .merge          (merge),
    .edit_tree      (edit_tree),
    .read_pending   (read_pending),
    .flight         (flight),
    .offer          (offer),
    .simple_pending (simple_pending),
    .tree_pending   (tree_pending),
    .write_taken    (write_taken),
    .walk_busy      (walk_busy),
    .walk_done      (walk_done),
    .walk_error     (walk_error),
    .walk_finished  (walk_finished),
    .build_start    (build_start),
    .build_insert   (build_insert),
    .build_stage    (build_stage),
    .build_split    (build_split),
    .build_join     (build_join),
    .build_at_root  (build_at_root),
    .build_done     (build_done),
    .split_done     (split_done),
    .split_fits     (split_fits),
    .free_split     (free_split)
);
