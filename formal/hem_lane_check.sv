// Accept, answer and ready rules of one lookup lane.
module hem_lane_check
  import hem_pkg::*;
#(
    parameter hem_cfg_t CFG = HEM_CFG_PROOF,
    localparam int unsigned SLOT_W = $clog2(CFG.frame_len)
) (
    input logic              clk,
    input logic              rst_n,
    input logic [SLOT_W-1:0] slot_i,
    input logic              init_done_i,
    input logic              req_valid_i,
    input logic              req_ready_o,
    input logic [ TAG_W-1:0] req_tag_i,
    input logic              rsp_valid_o,
    input logic [ TAG_W-1:0] rsp_tag_i
);

  localparam int unsigned LATENCY = lookup_latency(CFG);

  // ACCEPT HISTORY
  // One place per cycle of the lane, so the oldest place is the request
  // that must be answered in this cycle.
  typedef struct packed {
    logic             valid;
    logic [TAG_W-1:0] tag;
  } accepted_t;

  accepted_t [LATENCY-1:0] history_q;
  logic accept;

  assign accept = req_valid_i && req_ready_o;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history_q <= '0;
    end else begin
      history_q[0] <= '{valid: accept, tag: accept ? req_tag_i : '0};
      for (int unsigned i = 1; i < LATENCY; i++) begin
        history_q[i] <= history_q[i-1];
      end
    end
  end

  // RULES
  logic answer_ok;
  logic tag_ok;
  logic ready_ok;

  assign answer_ok = rsp_valid_o == history_q[LATENCY-1].valid;
  assign tag_ok = !rsp_valid_o || rsp_tag_i == history_q[LATENCY-1].tag;
  assign ready_ok = req_ready_o == (init_done_i && slot_i != '0);

  // ASSERTIONS
  // Each property is one clocked expression, so the formal tools read it too.

  // Answered exactly once, at the lane latency
  assert property (@(posedge clk) !rst_n || answer_ok)
  else $error("hem_lane_check: response valid differs from the accept %0d cycles before", LATENCY);

  // In order, each answer carrying its own request's tag
  assert property (@(posedge clk) !rst_n || tag_ok)
  else
    $error(
        "hem_lane_check: response tag %h, the request %0d cycles before had %h",
        rsp_tag_i,
        LATENCY,
        history_q[LATENCY-1].tag
    );

  // Ready low in the reserved slot and before init only
  assert property (@(posedge clk) !rst_n || ready_ok)
  else $error("hem_lane_check: ready %b in slot %0d", req_ready_o, slot_i);

  // COVER
  cover property (@(posedge clk) rst_n && rsp_valid_o && history_q[LATENCY-2].valid);

endmodule
