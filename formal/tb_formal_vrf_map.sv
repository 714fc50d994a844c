// Proof harness of the VRF map with free requests, deltas and uses.
module tb_formal_vrf_map
  import hem_pkg::*;
#(
    parameter hem_cfg_t CFG = HEM_CFG_PROOF,
    localparam int unsigned P = CFG.partitions,
    localparam int unsigned QD = CFG.queue_depth,
    localparam int unsigned V = CFG.vrfs
) (
    input logic                             clk,
    input logic                             rst_n,
    input hem_map_req_t                     map_wr_i,
    input hem_map_req_t                     map_rd_i,
    input hem_map_req_t                     part_query_i,
    input hem_route_delta_t                 route_delta_i,
    input logic                             init_done_i,
    input hem_mnt_root_t                    mnt_root_i,
    input hem_vrf_use_t     [P-1:0][QD-1:0] queue_vrf_i,
    input hem_vrf_use_t     [P-1:0]         suspended_vrf_i,
    input hem_vrf_use_t                     engine_vrf_i
);

  // Route counts are kept small so the shadow and the map word stay narrow
  // in the proof. The map's own counter is 20 bits wide.
  localparam int unsigned ROUTES_LIMIT = 3;

  hem_map_rsp_t map_wr_o;

  // Reads and queries only load the arbiter, so their answers are left open.
  // verilator lint_off PINCONNECTEMPTY
  hem_vrf_map #(
      .CFG(CFG)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .map_wr_i       (map_wr_i),
      .map_wr_o       (map_wr_o),
      .map_rd_i       (map_rd_i),
      .map_rd_o       (),
      .part_query_i   (part_query_i),
      .part_answer_o  (),
      .route_delta_i  (route_delta_i),
      .init_done_i    (init_done_i),
      .mnt_root_i     (mnt_root_i),
      .queue_vrf_i    (queue_vrf_i),
      .suspended_vrf_i(suspended_vrf_i),
      .engine_vrf_i   (engine_vrf_i),
      .fault_set_i    ('0),
      .fault_clear_i  ('0),
      .fault_select_i ('0),
      .fault_selected_o(),
      .fault_count_o  (),
      .fault_event_o  ()
  );
  // verilator lint_on PINCONNECTEMPTY

  hem_vrf_map_check #(
      .CFG     (CFG),
      .ROUTES_W(2)
  ) u_check (
      .clk            (clk),
      .rst_n          (rst_n),
      .map_wr_i       (map_wr_i),
      .map_wr_o       (map_wr_o),
      .route_delta_i  (route_delta_i),
      .init_done_i    (init_done_i),
      .mnt_root_i     (mnt_root_i),
      .queue_vrf_i    (queue_vrf_i),
      .suspended_vrf_i(suspended_vrf_i),
      .engine_vrf_i   (engine_vrf_i)
  );

  // RESET
  // The proof starts from this register's initial value, which holds the
  // reset for the first cycle only.
  // verilator lint_off PROCASSINIT
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end
  // verilator lint_on PROCASSINIT

  // ENVIRONMENT
  // Block init ends after the map's own walk and stays ended. Route deltas
  // and root writes never arrive faster than the delta queue drains.
  logic init_seen_q;
  logic root_write;
  int unsigned delta_room;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_seen_q <= 1'b0;
    end else if (init_done_i) begin
      init_seen_q <= 1'b1;
    end
  end

  assign root_write = init_done_i && mnt_root_i.op == MNT_WRITE;

  always_comb begin
    delta_room = int'(u_dut.delta_pop);
    for (int unsigned d = 0; d < 4; d++) begin
      delta_room += int'(!u_dut.delta_slot_valid[d]);
    end
  end

  always_comb begin
    assume (rst_n == started_q);
    assume (!init_done_i || !u_dut.init_q);
    assume (!init_seen_q || init_done_i);
    assume (int'(route_delta_i.valid) + int'(root_write) <= delta_room);
    assume (u_check.rule_root);
    assume (!map_rd_i.valid || int'(map_rd_i.vrf) < V);
    assume (!part_query_i.valid || int'(part_query_i.vrf) < V);
    assume (u_check.rule_delta);
    assume (!route_delta_i.valid || !u_dut.init_q);
    assume (u_check.rule_hold);
    assume (!route_delta_i.valid || route_delta_i.decrement
            || int'(u_check.routes_q[route_delta_i.vrf[1:0]]) < ROUTES_LIMIT);
  end

  // INDUCTION HELPERS
  // Map word counts equal the shadow counts less the deltas still queued,
  // the tree flags of the map words, overlaid by the newest queued root
  // writes, equal the shadow flags, and the pipeline registers agree with
  // the requests they carry. A map word is {partition, routes, trees}.
  localparam int unsigned VRF_IDX_W = (V > 1) ? $clog2(V) : 1;
  localparam int unsigned TREES_LSB = 0;
  localparam int unsigned ROUTES_LSB = 2;

  logic [V-1:0] count_match;
  logic [V-1:0] tree_match;
  logic [V-1:0][1:0] trees_seen;
  logic slots_ok;
  logic [19:0] slot_sum[V];

  always_comb begin
    slots_ok = 1'b1;
    for (int unsigned v = 0; v < V; v++) begin
      slot_sum[v] = 20'(u_check.routes_q[v]);
    end
    for (int unsigned d = 0; d < 4; d++) begin
      if (u_dut.delta_slot_valid[d]) begin
        if (int'(u_dut.delta_slot[d].vrf) >= V) begin
          slots_ok = 1'b0;
        end
      end
      if (u_dut.delta_slot_valid[d] && !u_dut.delta_slot[d].tree) begin
        if (u_dut.delta_slot[d].decrement) begin
          slot_sum[VRF_IDX_W'(u_dut.delta_slot[d].vrf)] =
              slot_sum[VRF_IDX_W'(u_dut.delta_slot[d].vrf)] + 1'b1;
        end else begin
          slot_sum[VRF_IDX_W'(u_dut.delta_slot[d].vrf)] =
              slot_sum[VRF_IDX_W'(u_dut.delta_slot[d].vrf)] - 1'b1;
        end
      end
      if (d > 0 && u_dut.delta_slot_valid[d] && !u_dut.delta_slot_valid[d-1]) begin
        slots_ok = 1'b0;
      end
    end
    for (int unsigned v = 0; v < V; v++) begin
      trees_seen[v] = u_dut.u_map_ram.g_flops.mem[v][TREES_LSB+:2];
    end
    for (int unsigned d = 0; d < 4; d++) begin
      if (u_dut.delta_slot_valid[d] && u_dut.delta_slot[d].tree) begin
        trees_seen[VRF_IDX_W'(u_dut.delta_slot[d].vrf)][u_dut.delta_slot[d].family] =
            u_dut.delta_slot[d].root_valid;
      end
    end
    for (int unsigned v = 0; v < V; v++) begin
      if (u_dut.init_q) begin
        count_match[v] = u_check.routes_q[v] == '0
            && (v >= int'(u_dut.init_idx_q)
            || u_dut.u_map_ram.g_flops.mem[v][ROUTES_LSB+:20] == '0);
        tree_match[v] = u_check.trees_q[v] == '0
            && (v >= int'(u_dut.init_idx_q) || u_dut.u_map_ram.g_flops.mem[v][TREES_LSB+:2] == '0);
      end else begin
        count_match[v] = u_dut.u_map_ram.g_flops.mem[v][ROUTES_LSB+:20] == slot_sum[v];
        tree_match[v]  = trees_seen[v] == u_check.trees_q[v];
      end
    end
  end

  // DELTA AGES
  // A delta waits at most POP_GAP cycles for each pop ahead of it, so the
  // oldest one in the queue is at most 23 cycles old. A route delta is at
  // least as old as the checker's quiet time of its VRF, so a full quiet time
  // leaves no count change of the VRF waiting.
  localparam int unsigned DELTA_DEPTH = 4;
  localparam int unsigned POP_GAP = 5;

  logic [DELTA_DEPTH-1:0][4:0] delta_age_q;
  logic [2:0] pop_wait_q;  // cycles the head has waited for its pop
  logic ages_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delta_age_q <= '0;
      pop_wait_q  <= '0;
    end else begin
      for (int unsigned d = 0; d < DELTA_DEPTH; d++) begin
        delta_age_q[d] <= u_dut.delta_slot_valid[d] ? delta_age_q[d] + 1'b1 : '0;
      end
      if (u_dut.delta_pop) begin
        for (int unsigned d = 0; d + 1 < DELTA_DEPTH; d++) begin
          delta_age_q[d] <= u_dut.delta_slot_valid[d+1] ? delta_age_q[d+1] + 1'b1 : '0;
        end
        delta_age_q[DELTA_DEPTH-1] <= '0;
      end
      if (u_dut.delta_pop || !u_dut.delta_slot_valid[0]) begin
        pop_wait_q <= '0;
      end else if (pop_wait_q != '1) begin
        pop_wait_q <= pop_wait_q + 1'b1;
      end
    end
  end

  always_comb begin
    ages_ok = 32'(pop_wait_q) <= POP_GAP;
    for (int unsigned d = 0; d < DELTA_DEPTH; d++) begin
      if (u_dut.delta_slot_valid[d]) begin
        if (32'(delta_age_q[d]) > (POP_GAP + 1) * (DELTA_DEPTH - 1 - d) + 32'(pop_wait_q)) begin
          ages_ok = 1'b0;
        end
        if (!u_dut.delta_slot[d].tree
            && delta_age_q[d] < u_check.quiet_q[VRF_IDX_W'(u_dut.delta_slot[d].vrf)]) begin
          ages_ok = 1'b0;
        end
      end
    end
  end

  // The helpers are sampled only out of reset.
  // verilator lint_off SYNCASYNCNET
  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert (count_match == '1);
      assert (tree_match == '1);
      assert (slots_ok);
      assert (ages_ok);
      assert (!u_dut.init_q || u_dut.delta_slot_valid == '0);
      assert (!u_dut.delta_issued_q || u_dut.delta_slot_valid[0]);
      assert (u_dut.delta_issued_q == (u_dut.op_valid_q && u_dut.op_src_q == 2'd3));
      assert (!u_dut.op_valid_q || u_dut.op_src_q == 2'd2 || int'(u_dut.op_vrf_q) < V);
      assert (!u_dut.op_valid_q || u_dut.op_src_q != 2'd3
              || (u_dut.delta_issued_q && u_dut.op_vrf_q == u_dut.delta_slot[0].vrf));
      assert (!u_dut.op_valid_q || u_dut.op_src_q != 2'd2
              || (u_dut.write_pend_q && u_dut.op_vrf_q == u_dut.write_vrf_q));
      assert (!u_dut.op_valid_q
              || u_dut.ram_rdata == u_dut.u_map_ram.g_flops.mem[VRF_IDX_W'(u_dut.op_vrf_q)]);
      assert (u_check.pend_q == (u_dut.write_pend_q || map_wr_o.valid));
      assert (!(u_dut.write_pend_q && map_wr_o.valid));
      assert (!map_wr_o.valid || !u_dut.op_valid_q || u_dut.op_src_q != 2'd2);
      assert (!u_check.pend_q || u_check.pend_vrf_q == u_dut.write_vrf_q);
      assert (!u_dut.read_pend_q || int'(u_dut.read_vrf_q) < V);
      assert (!u_dut.query_pend_q || int'(u_dut.query_vrf_q) < V);
      assert (!u_dut.init_q || !u_dut.op_valid_q);
    end
  end
  // verilator lint_on SYNCASYNCNET

endmodule
