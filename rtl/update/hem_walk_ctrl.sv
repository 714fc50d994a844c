// Range walk requests of the tree engine, their outcome and the resume context.
module hem_walk_ctrl
  import hem_pkg::*;
#(
    parameter hem_cfg_t CFG = HEM_CFG_FULL,
    parameter type walk_req_t = hem_walk_req_t,
    parameter type walk_rsp_t = hem_walk_rsp_t,
    parameter int unsigned PHASE_W = 2,  // phase code, opaque here
    localparam int unsigned SLOT_W = $clog2(CFG.frame_len)
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic       [  SLOT_W-1:0] slot_i,
    input  logic                      active_i,        // a command holds the engine
    input  logic                      grant_i,         // command granted this cycle
    input  hem_ctx_t                  grant_ctx_i,
    input  logic                      launch_i,        // offer a walk from the next cycle
    input  logic                      launch_first_i,  // from s, else from the resume key
    input  logic       [ PHASE_W-1:0] launch_phase_i,
    input  logic                      launch_below_i,
    input  hem_value_t                launch_value_i,
    input  logic       [   VRF_W-1:0] vrf_i,
    input  logic                      family_i,
    input  logic       [  ADDR_W-1:0] start_i,
    input  logic       [  ADDR_W-1:0] end_i,
    input  logic       [  CODE_W-1:0] len_i,
    input  logic                      wrote_i,         // the command wrote a word outside a walk
    output logic                      walk_valid_o,
    input  logic                      walk_ready_i,
    output walk_req_t                 walk_o,
    input  logic                      walk_done_i,
    input  walk_rsp_t                 walk_rsp_i,
    output logic                      resume_o,        // the granted command resumes a walk
    output logic       [ PHASE_W-1:0] resume_phase_o,
    output logic                      busy_o,          // walk offered or running
    output logic                      done_o,          // walk_done_i of our walk
    output logic                      finished_o,
    output logic                      error_o,
    output logic                      written_o,       // the command has written a word
    output hem_ctx_t                  ctx_o,           // context of an unfinished step
    output logic       [FRAMES_W-1:0] frames_o         // slot-0 cycles before this one
);

  // RESUME CONTEXT
  // Phase bit 2 keeps whether an earlier step of the command wrote a word.
  logic                     resume_q;
  logic       [PHASE_W-1:0] resume_phase_q;
  logic       [ ADDR_W-1:0] resume_key_q;
  hem_value_t               resume_value_q;
  logic                     written_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resume_q       <= 1'b0;
      resume_phase_q <= '0;
    end else if (grant_i) begin
      resume_q       <= grant_ctx_i.valid;
      resume_phase_q <= grant_ctx_i.valid ? grant_ctx_i.phase[PHASE_W-1:0] : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (grant_i) begin
      resume_key_q   <= grant_ctx_i.next_key;
      resume_value_q <= grant_ctx_i.value;
    end
  end

  assign resume_o       = resume_q;
  assign resume_phase_o = resume_phase_q;

  logic unused_ctx;
  assign unused_ctx = ^grant_ctx_i.phase[7:PHASE_W+1];

  // FRAMES
  // The step has one frame count, so that the chunk bound of a walk and the
  // grant bound count the same frames. The rewriter takes the count with the
  // walk, including the cycle it takes it in, and counts on while the walk
  // runs. Here the count stands still meanwhile and resumes from the
  // rewriter's at the done.
  logic                offer_q;
  logic                running_q;
  logic [FRAMES_W-1:0] frames_q;
  logic [FRAMES_W-1:0] frames_now;  // including this cycle
  logic [FRAMES_W-1:0] frames_back;

  assign frames_now = (slot_i == '0 && frames_q != '1) ? frames_q + 1'b1 : frames_q;
  assign frames_back = (slot_i == '0 && walk_rsp_i.frames != '1) ? walk_rsp_i.frames + 1'b1 :
      walk_rsp_i.frames;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frames_q <= '0;
    end else if (grant_i) begin
      frames_q <= FRAMES_W'(slot_i == '0);
    end else if (running_q && walk_done_i) begin
      frames_q <= frames_back;
    end else if (active_i && !running_q) begin
      frames_q <= frames_now;
    end
  end

  assign frames_o = frames_q;

  // REQUEST
  walk_req_t request_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_q   <= 1'b0;
      running_q <= 1'b0;
    end else if (launch_i) begin
      offer_q   <= 1'b1;
      running_q <= 1'b0;
    end else if (offer_q && walk_ready_i) begin
      offer_q   <= 1'b0;
      running_q <= 1'b1;
    end else if (running_q && walk_done_i) begin
      running_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (launch_i) begin
      request_q.vrf    <= vrf_i;
      request_q.family <= family_i;
      request_q.from   <= launch_first_i ? start_i : resume_key_q;
      request_q.to     <= end_i;
      request_q.below  <= launch_below_i;
      request_q.len    <= len_i;
      request_q.value  <= launch_first_i ? launch_value_i : resume_value_q;
      request_q.frames <= '0;
    end
  end

  assign walk_valid_o = offer_q;

  always_comb begin
    walk_o        = request_q;
    walk_o.frames = frames_now;
  end
  assign busy_o = offer_q || running_q;

  // OUTCOME
  logic                    done_q;
  walk_rsp_t               rsp_q;
  logic      [PHASE_W-1:0] phase_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q    <= 1'b0;
      written_q <= 1'b0;
      phase_q   <= '0;
    end else begin
      done_q <= running_q && walk_done_i;
      if (grant_i) begin
        written_q <= grant_ctx_i.valid && grant_ctx_i.phase[PHASE_W];
      end else if (wrote_i || (running_q && walk_done_i && walk_rsp_i.wrote)) begin
        written_q <= 1'b1;
      end
      if (launch_i) begin
        phase_q <= launch_phase_i;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (running_q && walk_done_i) begin
      rsp_q <= walk_rsp_i;
    end
  end

  assign done_o     = done_q;
  assign finished_o = rsp_q.finished;
  assign error_o    = rsp_q.error;
  assign written_o  = written_q;

  always_comb begin
    ctx_o                    = '0;
    ctx_o.valid              = 1'b1;
    ctx_o.next_key           = rsp_q.next_key;
    ctx_o.phase[PHASE_W-1:0] = phase_q;
    ctx_o.phase[PHASE_W]     = written_q;
    ctx_o.value              = request_q.value;
  end

  // The frame count comes back at the done itself, and the written flag is
  // kept here.
  logic unused_rsp;
  assign unused_rsp = ^{rsp_q.frames, rsp_q.wrote};

  // ASSERTIONS
  // Lint reads the reset in disable iff as a synchronous use of rst_n.
  // verilator lint_off SYNCASYNCNET
`ifndef SYNTHESIS
  // The frame count of an offered walk is live.
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_valid_o && !walk_ready_i |=> walk_valid_o && $stable(
      request_q
  ))
  else $error("hem_walk_ctrl: walk request changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n)
      running_q && walk_done_i |-> walk_rsp_i.frames >= frames_q)
  else $error("hem_walk_ctrl: walk returned fewer frames than it took");

  assert property (@(posedge clk) disable iff (!rst_n) launch_i |-> !busy_o)
  else $error("hem_walk_ctrl: walk launched while one runs");

  assert property (@(posedge clk) disable iff (!rst_n) launch_i |-> launch_phase_i != '0)
  else $error("hem_walk_ctrl: walk launched without a phase");

  // A chunk may stop inside the address it started at. The walk keeps its
  // place among the entries of that address itself, so the key may repeat.
  assert property (@(posedge clk) disable iff (!rst_n)
      running_q && walk_done_i && !walk_rsp_i.finished && !walk_rsp_i.error |->
      walk_rsp_i.next_key >= request_q.from && walk_rsp_i.next_key <= request_q.to)
  else $error("hem_walk_ctrl: unfinished walk moved back or past its range");

  assert property (@(posedge clk) disable iff (!rst_n)
      grant_i && grant_ctx_i.valid |-> grant_ctx_i.phase[PHASE_W-1:0] != '0)
  else $error("hem_walk_ctrl: resume grant without a phase");
`endif
  // verilator lint_on SYNCASYNCNET

endmodule
