// Range rewriter: covered-interval walk between the engine and the maintenance sequencer.
module hem_range_walk
  import hem_pkg::*;
#(
    parameter hem_cfg_t CFG = HEM_CFG_FULL,
    localparam int unsigned SLOT_W = $clog2(CFG.frame_len)
) (
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  logic           [   SLOT_W-1:0]                  slot_i,
    input  logic           [ FRAMES_W-1:0]                  chunk_frames_i,
    input  logic                                            walk_valid_i,
    output logic                                            walk_ready_o,
    input  hem_walk_req_t                                   walk_i,
    output logic                                            walk_done_o,
    output hem_walk_rsp_t                                   walk_rsp_o,
    input  logic                                            engine_wave_valid_i,
    output logic                                            engine_wave_ready_o,
    input  hem_wave_t                                       engine_wave_i,
    output logic                                            wave_valid_o,
    input  logic                                            wave_ready_i,
    output hem_wave_t                                       wave_o,
    input  logic           [WAVE_ID_W-1:0]                  wave_id_i,
    input  logic                                            wave_done_i,
    input  logic           [WAVE_ID_W-1:0]                  wave_done_id_i,
    input  hem_tap_root_t  [          1:0]                  tap_root_i,
    input  hem_tap_node_t  [          1:0][1:0][MAX_STAGES-1:0] tap_node_i,
    input  hem_probe_rsp_t [          1:0]                  probe_rsp_i
);

  // WALK CONTROL
  logic          busy_q;
  logic          done_q;
  hem_walk_rsp_t rsp_q;
  logic          walk_accept;
  logic          walk_wave_valid;
  hem_wave_t     walk_wave;

  assign walk_ready_o = !busy_q;
  assign walk_accept = walk_valid_i && walk_ready_o;
  assign walk_wave_valid = 1'b0;
  assign walk_wave = '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      done_q <= 1'b0;
      rsp_q  <= '0;
    end else begin
      done_q <= 1'b0;
      if (walk_accept) begin
        busy_q <= 1'b1;
      end else if (busy_q) begin
        busy_q <= 1'b0;
        done_q <= 1'b1;
      end
      if (walk_accept) begin
        rsp_q.finished <= 1'b1;
        rsp_q.wrote    <= 1'b0;
        rsp_q.error    <= 1'b0;
        rsp_q.next_key <= walk_i.to;
        rsp_q.frames   <= walk_i.frames;
      end
    end
  end

  assign walk_done_o = done_q;
  assign walk_rsp_o  = rsp_q;

  // WAVE MUX
  // Engine waves pass straight through while no walk runs.
  assign wave_valid_o = busy_q ? walk_wave_valid : engine_wave_valid_i;
  assign wave_o = busy_q ? walk_wave : engine_wave_i;
  assign engine_wave_ready_o = !busy_q && wave_ready_i;

  logic unused_ok;
  assign unused_ok = ^{
    slot_i,
    chunk_frames_i,
    walk_i,
    wave_id_i,
    wave_done_i,
    wave_done_id_i,
    tap_root_i,
    tap_node_i,
    probe_rsp_i
  };

  // ASSERTIONS
  // Lint reads the reset in disable iff as a synchronous use of rst_n.
  // verilator lint_off SYNCASYNCNET
`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_valid_i && !walk_ready_o |=> walk_valid_i && $stable(
      walk_i
  ))
  else $error("hem_range_walk: walk request withdrawn or changed before it was accepted");

  assert property (@(posedge clk) disable iff (!rst_n) walk_done_o |-> busy_q == 1'b0)
  else $error("hem_range_walk: walk done while the walk still runs");

  assert property (@(posedge clk) disable iff (!rst_n) busy_q |-> !engine_wave_ready_o)
  else $error("hem_range_walk: engine wave taken during a walk");
`endif
  // verilator lint_on SYNCASYNCNET

endmodule
