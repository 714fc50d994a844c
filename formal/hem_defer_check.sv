// Deferred free against lookups in flight: a handed-over word returns to its free list only after they leave.
module hem_defer_check
  import hem_pkg::*;
#(
    parameter hem_cfg_t CFG = HEM_CFG_PROOF,
    localparam int unsigned NODE_PTR_W = CFG.ptr_w
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  lookup_i,          // a lookup accepted on either lane
    input logic                  track_pick_i,      // track the word handed over now
    input logic                  handover_valid_i,
    input logic [   CLASS_W-1:0] handover_class_i,
    input logic [NODE_PTR_W-1:0] handover_ptr_i,
    input logic                  give_valid_i,      // word returned to its free list
    input logic [   CLASS_W-1:0] give_class_i,
    input logic [NODE_PTR_W-1:0] give_ptr_i
);

  localparam int unsigned LATENCY = lookup_latency(CFG);

  // TRACKED WORD
  logic tracking_q;
  logic [CLASS_W-1:0] class_q;
  logic [NODE_PTR_W-1:0] ptr_q;
  logic pick;
  logic give;

  assign pick = !tracking_q && track_pick_i && handover_valid_i;
  assign give = tracking_q && give_valid_i && give_class_i == class_q && give_ptr_i == ptr_q;

  // LOOKUPS IN FLIGHT
  // Place i holds the lookup accepted i + 1 cycles ago, which is in its lane
  // up to and including its response cycle. Old ones were accepted no later
  // than the tracked word's handover.
  logic [LATENCY-1:0] lane_q;
  logic [LATENCY-1:0] old_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracking_q <= 1'b0;
      class_q    <= '0;
      ptr_q      <= '0;
      lane_q     <= '0;
      old_q      <= '0;
    end else begin
      lane_q <= {lane_q[LATENCY-2:0], lookup_i};
      if (pick) begin
        tracking_q <= 1'b1;
        class_q    <= handover_class_i;
        ptr_q      <= handover_ptr_i;
        old_q      <= {lane_q[LATENCY-2:0], lookup_i};
      end else begin
        old_q <= {old_q[LATENCY-2:0], 1'b0};
        if (give) begin
          tracking_q <= 1'b0;
        end
      end
    end
  end

  // RULES
  logic give_ok;
  logic old_ok;

  assign give_ok = !give || old_q == '0;
  assign old_ok  = (old_q & ~lane_q) == '0 && (tracking_q || old_q == '0);

  // ASSERTIONS
  // Each property is one clocked expression, so the formal tools read it too.

  // No return while a lookup older than the handover is in a lane
  assert property (@(posedge clk) !rst_n || give_ok)
  else
    $error(
        "hem_defer_check: class %0d word %0d returned with lookups from before its handover in flight",
        class_q,
        ptr_q
    );

  assert property (@(posedge clk) !rst_n || old_ok)
  else $error("hem_defer_check: lookup record out of step");

  // COVER
  cover property (@(posedge clk) rst_n && give);

endmodule
