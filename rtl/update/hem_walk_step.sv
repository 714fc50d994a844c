// Range walk of a tree command: whether and when it walks, from where, and what the walk leaves.
module hem_walk_step
  import hem_pkg::*;
#(
    parameter hem_cfg_t CFG = HEM_CFG_FULL,
    parameter type walk_req_t = hem_walk_req_t,
    parameter type walk_rsp_t = hem_walk_rsp_t,
    localparam int unsigned SLOT_W = $clog2(CFG.frame_len)
) (
    input logic clk,
    input logic rst_n,
    input logic [SLOT_W-1:0] slot_i,
    input logic grant_i,  // command granted this cycle
    input hem_ctx_t grant_ctx_i,
    input logic idle_i,  // engine in its idle state
    input logic prep_i,  // engine in its prep state
    input logic decide_i,  // engine in its decide state
    input logic free_i,  // engine in its free state
    input logic walk_i,  // engine in its walk state
    input logic enter_i,  // the walk state follows
    input logic launch_i,  // first cycle of the walk state
    input logic tree_i,
    input logic remove_i,
    input logic root_valid_i,
    input logic leaf_shared_i,
    input logic inner_touch_i,  // lane 0's path holds an entry in [s, e+1]
    input logic inner_match_i,
    input logic inner_other_i,
    input logic drop_i,  // passes of a split delete
    input logic bound_inner_i,
    input logic bound_shared_i,
    input logic bound_adjacent_i,
    input logic bound_valid_i,  // e is not all ones
    input logic [MAX_STAGES-1:0] path_seen_i,  // lane 0
    input logic [MAX_STAGES-1:0][COUNT_W:0] path_index_i,
    input hem_node_t [MAX_STAGES-1:0] path_node_i,
    input hem_status_e decide_status_i,
    input logic decide_replace_i,
    input logic decide_split_i,
    input logic decide_edit_i,
    input logic two_leaf_i,
    input logic bound_pass_i,
    input logic inner_delete_i,
    input hem_value_t inner_under_i,  // covering route of an inner entry
    input hem_value_t own_under_i,  // covering route from the leaf edit
    input logic [VRF_W-1:0] vrf_i,
    input logic family_i,
    input logic [ADDR_W-1:0] start_i,
    input logic [ADDR_W-1:0] end_i,
    input logic [CODE_W-1:0] len_i,
    input logic [NH_W-1:0] next_hop_i,
    input logic wrote_i,  // the command wrote a word outside a walk
    output logic walk_valid_o,
    input logic walk_ready_i,
    output walk_req_t walk_o,
    input logic walk_done_i,
    input walk_rsp_t walk_rsp_i,
    output logic need_o,  // the command's range needs a walk
    output logic first_o,  // decision starts a walk before any write
    output logic walked_o,  // delete's walk done, entries still to go
    output logic after_o,  // the insert walks once its waves are done
    output logic suspend_o,
    output logic resume_o,  // the granted command resumes a walk
    output logic delete_o,  // the walk is a delete's, entries follow
    output logic busy_o,
    output logic done_o,
    output logic finished_o,
    output logic error_o,
    output logic written_o,
    output hem_ctx_t ctx_o,
    output logic [FRAMES_W-1:0] frames_o  // frames of the step so far
);

  localparam int unsigned LEAF_STAGE = CFG.stages - 1;

  // Step of a command that a resume grant returns to.
  localparam int unsigned PHASE_W = 2;
  localparam logic [PHASE_W-1:0] WALK_INSERT = 2'd1;  // structure done, walk [s, e]
  localparam logic [PHASE_W-1:0] WALK_REPLACE = 2'd2;  // walk only
  localparam logic [PHASE_W-1:0] WALK_DELETE = 2'd3;  // walk, then remove the entries

  // NEED
  // The walk rewrites the values of [s, e] that lie outside the leaf the
  // command edits. An insert walks after its own writes and a delete before
  // them, so that every address changes its answer once. A replace that
  // reaches beyond its leaf is a walk only.
  logic rightmost;  // lane 0's leaf is the last of the tree
  logic walk_skip;  // delete whose leaf holds all of [s, e]
  logic walk_need;
  logic walk_first;
  logic walked_q;

  always_comb begin
    rightmost = 1'b1;
    for (int unsigned stage = 0; stage < LEAF_STAGE; stage++) begin
      if (path_seen_i[stage] && path_index_i[stage] != (COUNT_W + 1)'(path_node_i[stage].count))
      begin
        rightmost = 1'b0;
      end
    end
  end

  // A delete whose boundary is held in an internal node on lane 0's path,
  // with no other internal entry of the path in [s, e+1], finds every entry
  // of [s, e] in lane 0's leaf, and the leaf edit gives them their value.
  assign walk_skip = remove_i && !drop_i && bound_inner_i && bound_shared_i && bound_adjacent_i &&
      !inner_match_i && !inner_other_i;
  assign walk_need = tree_i && root_valid_i &&
      (((!leaf_shared_i || inner_touch_i) && !walk_skip) || (!bound_valid_i && !rightmost));
  assign walk_first = decide_status_i == ST_SUCCESS &&
      (decide_replace_i || (remove_i && (walk_need || decide_split_i) && !walked_q));

  assign need_o = walk_need;
  assign first_o = walk_first;

  // LAUNCH
  logic                     from_start_q;
  logic       [PHASE_W-1:0] phase_q;
  hem_value_t               value_q;
  logic       [PHASE_W-1:0] resume_phase;

  always_ff @(posedge clk) begin
    if (enter_i) begin
      from_start_q <= !prep_i;
      if (prep_i) begin
        phase_q <= resume_phase;
      end else if (free_i) begin
        phase_q <= WALK_INSERT;
      end else begin
        phase_q <= decide_replace_i ? WALK_REPLACE : WALK_DELETE;
      end
      if (decide_replace_i || free_i) begin
        value_q <= '{len: len_i, next_hop: next_hop_i};
      end else begin
        value_q <= inner_delete_i ? inner_under_i : own_under_i;
      end
    end
  end

  assign delete_o = phase_q == WALK_DELETE;

  // OUTCOME
  logic walk_done;
  logic walk_finished;
  logic walk_error;
  logic after_q;
  logic suspend_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walked_q  <= 1'b0;
      after_q   <= 1'b0;
      suspend_q <= 1'b0;
    end else if (idle_i) begin
      walked_q  <= 1'b0;
      after_q   <= 1'b0;
      suspend_q <= 1'b0;
    end else begin
      if (decide_i) begin
        after_q <= decide_status_i == ST_SUCCESS && !remove_i && decide_edit_i && walk_need &&
            !two_leaf_i && !bound_pass_i;
      end
      if (walk_i && walk_done) begin
        walked_q  <= walk_finished && phase_q == WALK_DELETE;
        suspend_q <= !walk_finished && !walk_error;
      end
    end
  end

  assign walked_o   = walked_q;
  assign after_o    = after_q;
  assign suspend_o  = suspend_q;
  assign done_o     = walk_done;
  assign finished_o = walk_finished;
  assign error_o    = walk_error;

  // WALK REQUESTS
  hem_walk_ctrl #(
      .CFG       (CFG),
      .walk_req_t(walk_req_t),
      .walk_rsp_t(walk_rsp_t),
      .PHASE_W   (PHASE_W)
  ) u_walk_ctrl (
      .clk           (clk),
      .rst_n         (rst_n),
      .slot_i        (slot_i),
      .active_i      (!idle_i),
      .grant_i       (grant_i),
      .grant_ctx_i   (grant_ctx_i),
      .launch_i      (launch_i),
      .launch_first_i(from_start_q),
      .launch_phase_i(phase_q),
      .launch_below_i(phase_q == WALK_INSERT),
      .launch_value_i(value_q),
      .vrf_i         (vrf_i),
      .family_i      (family_i),
      .start_i       (start_i),
      .end_i         (end_i),
      .len_i         (len_i),
      .wrote_i       (wrote_i),
      .walk_valid_o  (walk_valid_o),
      .walk_ready_i  (walk_ready_i),
      .walk_o        (walk_o),
      .walk_done_i   (walk_done_i),
      .walk_rsp_i    (walk_rsp_i),
      .resume_o      (resume_o),
      .resume_phase_o(resume_phase),
      .busy_o        (busy_o),
      .done_o        (walk_done),
      .finished_o    (walk_finished),
      .error_o       (walk_error),
      .written_o     (written_o),
      .ctx_o         (ctx_o),
      .frames_o      (frames_o)
  );

  // ASSERTIONS
  // Lint reads the reset in disable iff as a synchronous use of rst_n.
  // verilator lint_off SYNCASYNCNET
`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) enter_i && prep_i |-> resume_o)
  else $error("hem_walk_step: walk entered from the prep state without a resume");

  assert property (@(posedge clk) disable iff (!rst_n) after_q |-> !remove_i)
  else $error("hem_walk_step: delete set to walk after its writes");

  assert property (@(posedge clk) disable iff (!rst_n) !(walked_q && suspend_q))
  else $error("hem_walk_step: finished delete walk marked for suspension");

  assert property (@(posedge clk) disable iff (!rst_n) walk_done |-> walk_i)
  else $error("hem_walk_step: walk done outside the walk state");
`endif
  // verilator lint_on SYNCASYNCNET

endmodule
