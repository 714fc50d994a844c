// Map write refusal rule of the VRF map, checked from its ports.
module hem_vrf_map_check
  import hem_pkg::*;
#(
    parameter hem_cfg_t CFG = HEM_CFG_PROOF,
    parameter int unsigned ROUTES_W = 20,
    localparam int unsigned P = CFG.partitions,
    localparam int unsigned QD = CFG.queue_depth,
    localparam int unsigned V = CFG.vrfs
) (
    input logic                             clk,
    input logic                             rst_n,
    input hem_map_req_t                     map_wr_i,
    // Only the verdict of an answer is part of the rule.
    // verilator lint_off UNUSEDSIGNAL
    input hem_map_rsp_t                     map_wr_o,
    // verilator lint_on UNUSEDSIGNAL
    input hem_route_delta_t                 route_delta_i,
    input logic                             init_done_i,
    // Only the valid flag of a written root is part of the rule.
    // verilator lint_off UNUSEDSIGNAL
    input hem_mnt_root_t                    mnt_root_i,
    // verilator lint_on UNUSEDSIGNAL
    input hem_vrf_use_t     [P-1:0][QD-1:0] queue_vrf_i,
    input hem_vrf_use_t     [P-1:0]         suspended_vrf_i,
    input hem_vrf_use_t                     engine_vrf_i
);

  localparam int unsigned VRF_IDX_W = (V > 1) ? $clog2(V) : 1;

  typedef logic [ROUTES_W-1:0] routes_t;

  // SHADOW ROUTE COUNTS
  // Every delta handed over is counted at once, whether or not the map has
  // written it yet.
  routes_t [V-1:0] routes_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      routes_q <= '0;
    end else if (route_delta_i.valid) begin
      if (route_delta_i.decrement) begin
        routes_q[VRF_IDX_W'(route_delta_i.vrf)] <= routes_q[VRF_IDX_W'(route_delta_i.vrf)] - 1'b1;
      end else begin
        routes_q[VRF_IDX_W'(route_delta_i.vrf)] <= routes_q[VRF_IDX_W'(route_delta_i.vrf)] + 1'b1;
      end
    end
  end

  // SHADOW TREE FLAGS
  // A tree holds a word exactly while its root is valid. Every root-table
  // write after init is taken at once.
  logic [V-1:0][1:0] trees_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trees_q <= '0;
    end else if (init_done_i && mnt_root_i.op == MNT_WRITE) begin
      trees_q[VRF_IDX_W'(mnt_root_i.vrf)][mnt_root_i.family] <= mnt_root_i.root.valid;
    end
  end

  // WRITE IN FLIGHT
  // Mirrors the map's own request latch: a write is taken when none is
  // waiting or being answered.
  logic pend_q;
  logic [VRF_W-1:0] pend_vrf_q;
  logic [PART_W-1:0] pend_partition_q;
  logic take;

  assign take = map_wr_i.valid && !pend_q && !map_wr_o.valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_q           <= 1'b0;
      pend_vrf_q       <= '0;
      pend_partition_q <= '0;
    end else if (map_wr_o.valid) begin
      pend_q <= 1'b0;
    end else if (take) begin
      pend_q           <= 1'b1;
      pend_vrf_q       <= map_wr_i.vrf;
      pend_partition_q <= map_wr_i.partition;
    end
  end

  // DELTA QUIET TIME
  // Deltas wait in the map's own queue for a few cycles before they are
  // written, and the map refuses a VRF while a count change of it is waiting.
  // The queue is empty out of reset, so every quiet time starts full.
  localparam int unsigned QUIET = 24;

  logic [V-1:0][4:0] quiet_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet_q <= '{default: 5'(QUIET)};
    end else begin
      for (int unsigned v = 0; v < V; v++) begin
        if (route_delta_i.valid && int'(route_delta_i.vrf) == v) begin
          quiet_q[v] <= '0;
        end else if (quiet_q[v] != 5'(QUIET)) begin
          quiet_q[v] <= quiet_q[v] + 1'b1;
        end
      end
    end
  end

  // VRF STATE
  // The write is decided one cycle before its answer, from the count and
  // the uses of that cycle. A VRF or partition beyond the configuration is
  // always refused.
  logic in_range;
  logic in_use;
  logic clear;
  logic settled;
  logic clear_q;
  logic clear_since_take_q;  // settled in every cycle since the write was taken

  always_comb begin
    in_range = int'(pend_vrf_q) < V && int'(pend_partition_q) < P;
    in_use   = engine_vrf_i.valid && engine_vrf_i.vrf == pend_vrf_q;
    for (int unsigned p = 0; p < P; p++) begin
      if (suspended_vrf_i[p].valid && suspended_vrf_i[p].vrf == pend_vrf_q) begin
        in_use = 1'b1;
      end
      for (int unsigned q = 0; q < QD; q++) begin
        if (queue_vrf_i[p][q].valid && queue_vrf_i[p][q].vrf == pend_vrf_q) begin
          in_use = 1'b1;
        end
      end
    end
    clear   = pend_q && in_range && !in_use && routes_q[VRF_IDX_W'(pend_vrf_q)] == '0
        && trees_q[VRF_IDX_W'(pend_vrf_q)] == '0;
    settled = clear && quiet_q[VRF_IDX_W'(pend_vrf_q)] == 5'(QUIET);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_q            <= 1'b0;
      clear_since_take_q <= 1'b0;
    end else begin
      clear_q <= clear;
      if (take) begin
        clear_since_take_q <= 1'b1;
      end else if (pend_q && !settled) begin
        clear_since_take_q <= 1'b0;
      end
    end
  end

  // INPUT RULES
  // A route count changes only when a command completes, so the engine
  // still holds its VRF in that cycle. A write is held until its answer.
  // Root writes name a VRF of the configuration.
  logic rule_delta;
  logic rule_hold;
  logic rule_root;

  assign rule_root = !(init_done_i && mnt_root_i.op == MNT_WRITE) || int'(mnt_root_i.vrf) < V;

  assign rule_delta = !route_delta_i.valid
      || (engine_vrf_i.valid && engine_vrf_i.vrf == route_delta_i.vrf
      && int'(route_delta_i.vrf) < V
      && (route_delta_i.decrement ? routes_q[VRF_IDX_W'(route_delta_i.vrf)] != '0
                                  : routes_q[VRF_IDX_W'(route_delta_i.vrf)] != '1));
  assign rule_hold = !pend_q || map_wr_o.valid || (map_wr_i.valid && map_wr_i.vrf == pend_vrf_q);

  // ASSERTIONS
  // Each property is one clocked expression, so the formal tools read it too.
  assert property (@(posedge clk) !rst_n || rule_delta)
  else $error("hem_vrf_map_check: route delta without a command of its VRF on the engine");

  assert property (@(posedge clk) !rst_n || rule_hold)
  else $error("hem_vrf_map_check: map write dropped or changed before its answer");

  assert property (@(posedge clk) !rst_n || rule_root)
  else $error("hem_vrf_map_check: root write of VRF %0d out of range", mnt_root_i.vrf);

  // Refusal rule
  assert property (@(posedge clk) !rst_n || !(map_wr_o.valid && map_wr_o.ok) || clear_q)
  else
    $error(
        "hem_vrf_map_check: map write of VRF %0d taken while it held routes or a tree, or was in use",
        pend_vrf_q
    );

  // An empty idle VRF is remapped
  assert property (@(posedge clk) !rst_n || !map_wr_o.valid || map_wr_o.ok || !clear_since_take_q)
  else $error("hem_vrf_map_check: map write of empty idle VRF %0d refused", pend_vrf_q);

  cover property (@(posedge clk) rst_n && map_wr_o.valid && map_wr_o.ok);
  cover property (@(posedge clk) rst_n && map_wr_o.valid && !map_wr_o.ok);
  cover property (@(posedge clk) rst_n && map_wr_o.valid && clear_since_take_q);

  // A write refused for a tree alone, with no route counted
  logic tree_only_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tree_only_q <= 1'b0;
    end else begin
      tree_only_q <= pend_q && in_range && !in_use && routes_q[VRF_IDX_W'(pend_vrf_q)] == '0
          && trees_q[VRF_IDX_W'(pend_vrf_q)] != '0;
    end
  end

  cover property (@(posedge clk) rst_n && map_wr_o.valid && !map_wr_o.ok && tree_only_q);

endmodule
