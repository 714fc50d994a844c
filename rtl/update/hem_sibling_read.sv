// Sibling reads of a delete that repairs an underfull node, and their taps.
module hem_sibling_read
  import hem_pkg::*;
#(
    parameter hem_cfg_t CFG = HEM_CFG_FULL,
    parameter int unsigned MAX_WAVES = 3,  // waves of the engine in flight
    parameter int unsigned FLIGHT_W  = 2
) (
    input logic clk,
    input logic rst_n,
    input logic decide_i,  // engine in its decide state
    input logic decide_view_i,  // decision inputs final
    input logic read_i,  // engine in its read state
    input logic reading_i,  // read or read-wait state
    input logic read_next_i,  // the decision goes on to reads
    input logic wave_accept_i,
    input logic [MAX_STAGES-1:0] read_pick_i,  // picks of the offered wave
    input logic [MAX_STAGES-1:0] merge_read_i,  // levels the merge plan reads
    input logic family_i,
    input logic [MAX_STAGES-1:0][COUNT_W:0] path_index_i,  // lane 0
    input hem_node_t [MAX_STAGES-1:0] path_node_i,
    input logic remove_i,
    input logic probe_sibling_i,  // lane 1's buffer holds a sibling probe's path
    input logic probe_leaf_seen_i,  // lane 1's leaf word taken
    input logic [PTR_W-1:0] probe_leaf_ptr_i,
    input logic [FLIGHT_W-1:0] flight_i,
    input logic [MAX_WAVES-1:0][WAVE_ID_W-1:0] flight_id_i,
    input hem_tap_node_t [1:0][MAX_STAGES-1:0] tap_node_i,  // lane 0
    output logic [MAX_STAGES-1:0] sibling_tap_o,
    output logic [MAX_STAGES-1:0] read_pending_o,
    output logic [MAX_STAGES-1:0][PTR_W-1:0] read_ptr_o,
    output logic leaf_right_o  // a middle leaf repairs with its right sibling
);

  localparam int unsigned LEAF_STAGE = CFG.stages - 1;

  // SIBLING POINTERS
  // Sibling of each path node, left of it unless it is its parent's first
  // child. A level without a parent gives an unused pointer.
  logic [MAX_STAGES-1:0][PTR_W-1:0] sibling_ptr;

  always_comb begin
    sibling_ptr = '0;
    for (int unsigned stage = 1; stage < MAX_STAGES; stage++) begin
      for (int unsigned j = 0; j < MAX_CHILDREN; j++) begin
        if (path_index_i[stage-1] != '0 && (COUNT_W + 1)'(j) + 1'b1 == path_index_i[stage-1]) begin
          sibling_ptr[stage] = path_node_i[stage-1].children[j];
        end
        if (path_index_i[stage-1] == '0 && j == 1) begin
          sibling_ptr[stage] = path_node_i[stage-1].children[j];
        end
      end
    end
  end

  // SIBLING FROM THE PROBE
  // A delete's leaf takes the sibling that a sibling probe fetches, the
  // right one unless the leaf is its parent's last child, also when lane 1
  // did not fetch it and it is read in a wave. Nodes above the leaf take the
  // left one unless they are the first child. The two rules differ for a
  // leaf in the middle, which the cascade is told of.
  logic                             leaf_fetched;
  logic [MAX_STAGES-1:0]            fetched;
  logic [MAX_STAGES-1:0][PTR_W-1:0] plan_ptr;
  logic                             leaf_right;
  logic                             leaf_middle;
  logic [PTR_W-1:0]                 neighbour_ptr;

  assign leaf_fetched = probe_sibling_i && probe_leaf_seen_i;

  always_comb begin
    neighbour_ptr = '0;
    for (int unsigned j = 0; j < MAX_CHILDREN; j++) begin
      if (path_index_i[LEAF_STAGE-1] < (COUNT_W + 1)'(path_node_i[LEAF_STAGE-1].count) ?
          (COUNT_W + 1)'(j) == path_index_i[LEAF_STAGE-1] + 1'b1 :
          (COUNT_W + 1)'(j) + 1'b1 == path_index_i[LEAF_STAGE-1]) begin
        neighbour_ptr = path_node_i[LEAF_STAGE-1].children[j];
      end
    end
  end

  always_comb begin
    fetched  = '0;
    plan_ptr = sibling_ptr;
    fetched[LEAF_STAGE] = leaf_fetched;
    if (remove_i) begin
      plan_ptr[LEAF_STAGE] = leaf_fetched ? probe_leaf_ptr_i : neighbour_ptr;
    end
  end

  assign leaf_middle = path_index_i[LEAF_STAGE-1] != '0 &&
      path_index_i[LEAF_STAGE-1] < (COUNT_W + 1)'(path_node_i[LEAF_STAGE-1].count);
  assign leaf_right = remove_i && leaf_middle;

  // READ WAVES
  // Siblings land in lane 1's path buffer, which a delete no longer needs
  // once its leaf is known to be shared. The reads are loaded in the plan's
  // last cycle, so the first read wave is built in the decision from
  // registers alone, and the decision only keeps or clears them.
  logic                             plan_last;
  logic [MAX_STAGES-1:0]            read_pending_q;
  logic [MAX_STAGES-1:0][PTR_W-1:0] read_ptr_q;
  logic                             leaf_right_q;

  assign plan_last = decide_view_i && !decide_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pending_q <= '0;
      leaf_right_q   <= 1'b0;
    end else if (plan_last) begin
      read_pending_q <= merge_read_i & ~fetched;
      leaf_right_q   <= leaf_right;
    end else if (decide_i) begin
      read_pending_q <= read_next_i ? read_pending_q : '0;
    end else if (wave_accept_i && read_i) begin
      read_pending_q <= read_pending_q & ~read_pick_i;
    end
  end

  always_ff @(posedge clk) begin
    if (plan_last) begin
      read_ptr_q <= plan_ptr;
    end
  end

  assign leaf_right_o = leaf_right_q;

  assign read_pending_o = read_pending_q;
  assign read_ptr_o     = read_ptr_q;

  // SIBLING TAPS
  // Each stage's tap is matched against the engine's waves in flight on its
  // own id.
  logic [MAX_STAGES-1:0] sibling_tap;
  logic [MAX_STAGES-1:0] sibling_wave;

  always_comb begin
    sibling_wave = '0;
    for (int unsigned stage = 0; stage < MAX_STAGES; stage++) begin
      for (int unsigned i = 0; i < MAX_WAVES; i++) begin
        if (FLIGHT_W'(i) < flight_i && tap_node_i[family_i][stage].wave == flight_id_i[i]) begin
          sibling_wave[stage] = 1'b1;
        end
      end
    end
    for (int unsigned stage = 0; stage < MAX_STAGES; stage++) begin
      sibling_tap[stage] = reading_i && sibling_wave[stage] && tap_node_i[family_i][stage].valid &&
          read_ptr_q[stage] == tap_node_i[family_i][stage].ptr;
    end
  end

  assign sibling_tap_o = sibling_tap;

  // ASSERTIONS
  // Lint reads the reset in disable iff as a synchronous use of rst_n.
  // verilator lint_off SYNCASYNCNET
`ifndef SYNTHESIS
  function automatic bit one_tap_wave(hem_tap_node_t [MAX_STAGES-1:0] taps);
    for (int unsigned stage = 0; stage < MAX_STAGES; stage++) begin
      for (int unsigned other = 0; other < MAX_STAGES; other++) begin
        if (taps[stage].valid && taps[other].valid && taps[stage].wave != taps[other].wave) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(sibling_tap))
  else $error("hem_sibling_read: two sibling taps in a cycle");

  // Bubbles are a frame apart and stages three cycles apart, and the
  // sequencer refuses every frame length at which two bubbles reach node
  // stages in one cycle, so the valid taps of a cycle carry one wave id.
  assert property (@(posedge clk) disable iff (!rst_n) one_tap_wave(tap_node_i[family_i]))
  else $error("hem_sibling_read: node taps of two waves in one cycle");

  // Reads are only ever taken off the set the plan leaves.
  assert property (@(posedge clk) disable iff (!rst_n) !plan_last |=> (read_pending_q & ~$past(
      read_pending_q
  )) == '0)
  else $error("hem_sibling_read: sibling read added outside the plan's last cycle");

  // The decision sees the same reads and pointers as the plan's last cycle.
  assert property (@(posedge clk) disable iff (!rst_n)
      decide_i |-> read_pending_q == (merge_read_i & ~fetched) && read_ptr_q == plan_ptr)
  else $error("hem_sibling_read: sibling reads changed between the plan and the decision");

  // The sibling a probe fetched is the neighbour of the leaf in its parent.
  assert property (@(posedge clk) disable iff (!rst_n)
      decide_i && merge_read_i[LEAF_STAGE] && leaf_fetched |-> probe_leaf_ptr_i == neighbour_ptr)
  else $error("hem_sibling_read: fetched sibling is not the leaf's neighbour");

  assert property (@(posedge clk) disable iff (!rst_n) decide_i |-> !wave_accept_i)
  else $error("hem_sibling_read: wave taken in the decision");

  assert property (@(posedge clk) disable iff (!rst_n)
      read_i && wave_accept_i |-> (read_pick_i & ~read_pending_q) == '0)
  else $error("hem_sibling_read: read wave picked a level that is not pending");
`endif
  // verilator lint_on SYNCASYNCNET

endmodule
