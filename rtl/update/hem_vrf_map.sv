// VRF to partition map with per-VRF route counts, tree flags and faulted flags.
module hem_vrf_map
  import hem_pkg::*;
#(
    parameter hem_cfg_t CFG = HEM_CFG_FULL,
    localparam int unsigned P = CFG.partitions
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  hem_map_req_t                                      map_wr_i,
    output hem_map_rsp_t                                      map_wr_o,
    // The partition field of a read or a query carries nothing.
    // verilator lint_off UNUSEDSIGNAL
    input  hem_map_req_t                                      map_rd_i,
    output hem_map_rsp_t                                      map_rd_o,
    input  hem_map_req_t                                      part_query_i,
    // verilator lint_on UNUSEDSIGNAL
    output hem_map_rsp_t                                      part_answer_o,
    input  hem_route_delta_t                                  route_delta_i,
    input  logic                                              init_done_i,
    // Only the valid flag of a written root matters here.
    // verilator lint_off UNUSEDSIGNAL
    input  hem_mnt_root_t                                     mnt_root_i,
    // verilator lint_on UNUSEDSIGNAL
    input  hem_vrf_use_t     [    P-1:0][CFG.queue_depth-1:0] queue_vrf_i,
    input  hem_vrf_use_t     [    P-1:0]                      suspended_vrf_i,
    input  hem_vrf_use_t                                      engine_vrf_i,
    input  hem_vrf_use_t                                      fault_set_i,
    input  hem_vrf_use_t                                      fault_clear_i,
    input  logic             [VRF_W-1:0]                      fault_select_i,
    output logic                                              fault_selected_o,
    output logic             [  VRF_W:0]                      fault_count_o,
    output hem_vrf_use_t                                      fault_event_o
);

  // WORD FORMAT
  localparam int unsigned ROUTES_W = 20;
  localparam int unsigned V = CFG.vrfs;
  localparam int unsigned VRF_IDX_W = (V > 1) ? $clog2(V) : 1;
  localparam int unsigned QUEUE_DEPTH = CFG.queue_depth;
  localparam int unsigned DELTA_DEPTH = 4;

  typedef struct packed {
    logic [PART_W-1:0]   partition;
    logic [ROUTES_W-1:0] routes;
    logic [1:0]          trees;      // root valid, per family
  } map_word_t;

  localparam int unsigned WORD_W = $bits(map_word_t);

  // A delta changes the route count, or copies a root-table write into the
  // tree flag of its family.
  typedef struct packed {
    logic [VRF_W-1:0] vrf;
    logic             tree;
    logic             family;
    logic             root_valid;
    logic             decrement;
  } delta_t;

  // Requesters of the map port, served in turn
  typedef enum logic [1:0] {
    SOURCE_QUERY = 2'd0,
    SOURCE_READ  = 2'd1,
    SOURCE_WRITE = 2'd2,
    SOURCE_DELTA = 2'd3
  } source_e;

  localparam int unsigned NUM_SOURCES = 4;

  // INIT WALK
  // Every VRF starts in partition 0 with no route. Requests wait until the
  // walk is over.
  logic                 init_q;
  logic [VRF_IDX_W-1:0] init_idx_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_q     <= 1'b1;
      init_idx_q <= '0;
    end else if (init_q) begin
      if (init_idx_q == VRF_IDX_W'(V - 1)) begin
        init_q <= 1'b0;
      end
      init_idx_q <= init_idx_q + 1'b1;
    end
  end

  // REQUEST LATCHES
  // A request is taken while no request of its kind is waiting or being
  // answered, so a requester that holds valid until the answer is taken once.
  logic query_pend_q;
  logic [VRF_W-1:0] query_vrf_q;
  logic read_pend_q;
  logic [VRF_W-1:0] read_vrf_q;
  logic write_pend_q;
  logic [VRF_W-1:0] write_vrf_q;
  logic [PART_W-1:0] write_partition_q;
  logic query_done;
  logic read_done;
  logic write_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      query_pend_q <= 1'b0;
      query_vrf_q <= '0;
      read_pend_q <= 1'b0;
      read_vrf_q <= '0;
      write_pend_q <= 1'b0;
      write_vrf_q <= '0;
      write_partition_q <= '0;
    end else begin
      if (query_done) begin
        query_pend_q <= 1'b0;
      end else if (part_query_i.valid && !query_pend_q && !part_answer_o.valid) begin
        query_pend_q <= 1'b1;
        query_vrf_q  <= part_query_i.vrf;
      end
      if (read_done) begin
        read_pend_q <= 1'b0;
      end else if (map_rd_i.valid && !read_pend_q && !map_rd_o.valid) begin
        read_pend_q <= 1'b1;
        read_vrf_q  <= map_rd_i.vrf;
      end
      if (write_done) begin
        write_pend_q <= 1'b0;
      end else if (map_wr_i.valid && !write_pend_q && !map_wr_o.valid) begin
        write_pend_q <= 1'b1;
        write_vrf_q <= map_wr_i.vrf;
        write_partition_q <= map_wr_i.partition;
      end
    end
  end

  // ROUTE AND TREE DELTAS
  // Deltas wait in a short queue until their read-modify-write. A waiting
  // count change counts as a use of its VRF for the map write check, and the
  // newest waiting root write stands for the tree flag of its family. Root
  // writes of the init sequence are left out, because the init walk below
  // clears every flag.
  logic [DELTA_DEPTH-1:0] delta_slot_valid;
  delta_t [DELTA_DEPTH-1:0] delta_slot;
  logic delta_pop;
  logic delta_valid;
  delta_t delta_head;
  logic root_write;

  assign delta_valid = delta_slot_valid[0];
  assign delta_head  = delta_slot[0];
  assign root_write  = init_done_i && mnt_root_i.op == MNT_WRITE;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delta_slot_valid <= '0;
      delta_slot       <= '0;
    end else begin
      logic [DELTA_DEPTH-1:0] valid_next;
      delta_t [DELTA_DEPTH-1:0] slot_next;
      logic placed;
      logic root_placed;
      valid_next = delta_slot_valid;
      slot_next  = delta_slot;
      if (delta_pop) begin
        for (int unsigned d = 0; d + 1 < DELTA_DEPTH; d++) begin
          valid_next[d] = delta_slot_valid[d+1];
          slot_next[d]  = delta_slot[d+1];
        end
        valid_next[DELTA_DEPTH-1] = 1'b0;
        slot_next[DELTA_DEPTH-1]  = '0;
      end
      placed = 1'b0;
      root_placed = 1'b0;
      for (int unsigned d = 0; d < DELTA_DEPTH; d++) begin
        if (route_delta_i.valid && !valid_next[d] && !placed) begin
          valid_next[d] = 1'b1;
          slot_next[d] = '{
              vrf: route_delta_i.vrf,
              tree: 1'b0,
              family: 1'b0,
              root_valid: 1'b0,
              decrement: route_delta_i.decrement
          };
          placed = 1'b1;
        end else if (root_write && !valid_next[d] && !root_placed) begin
          valid_next[d] = 1'b1;
          slot_next[d] = '{
              vrf: mnt_root_i.vrf,
              tree: 1'b1,
              family: mnt_root_i.family,
              root_valid: mnt_root_i.root.valid,
              decrement: 1'b0
          };
          root_placed = 1'b1;
        end
      end
      delta_slot_valid <= valid_next;
      delta_slot       <= slot_next;
    end
  end

  // ARBITER
  // Round robin over the four requesters. A read-modify-write keeps the port
  // for its write in the next cycle, so every access sees the one before it.
  logic [NUM_SOURCES-1:0] want;
  logic [1:0] rr_q;
  logic issue;
  source_e issue_source;
  logic [VRF_W-1:0] issue_vrf;
  logic op_valid_q;
  source_e op_src_q;
  logic [VRF_W-1:0] op_vrf_q;
  logic op_rmw;
  logic delta_issued_q;

  assign want[SOURCE_QUERY] = query_pend_q && !(op_valid_q && op_src_q == SOURCE_QUERY);
  assign want[SOURCE_READ] = read_pend_q && !(op_valid_q && op_src_q == SOURCE_READ);
  assign want[SOURCE_WRITE] = write_pend_q && !(op_valid_q && op_src_q == SOURCE_WRITE);
  assign want[SOURCE_DELTA] = delta_valid && !delta_issued_q;
  assign op_rmw = op_valid_q && (op_src_q == SOURCE_WRITE || op_src_q == SOURCE_DELTA);
  assign issue = !init_q && !op_rmw && want != '0;

  always_comb begin
    issue_source = SOURCE_QUERY;
    for (int unsigned i = NUM_SOURCES; i > 0; i--) begin
      logic [1:0] candidate;
      candidate = rr_q + 2'(i - 1);
      if (want[candidate]) begin
        issue_source = source_e'(candidate);
      end
    end
    case (issue_source)
      SOURCE_QUERY: issue_vrf = query_vrf_q;
      SOURCE_READ: issue_vrf = read_vrf_q;
      SOURCE_WRITE: issue_vrf = write_vrf_q;
      default: issue_vrf = delta_head.vrf;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_q           <= '0;
      op_valid_q     <= 1'b0;
      op_src_q       <= SOURCE_QUERY;
      op_vrf_q       <= '0;
      delta_issued_q <= 1'b0;
    end else begin
      op_valid_q <= issue;
      if (issue) begin
        rr_q     <= 2'(issue_source) + 2'd1;
        op_src_q <= issue_source;
        op_vrf_q <= issue_vrf;
      end
      if (issue && issue_source == SOURCE_DELTA) begin
        delta_issued_q <= 1'b1;
      end else if (delta_pop) begin
        delta_issued_q <= 1'b0;
      end
    end
  end

  map_word_t ram_rdata;

  // MAP WRITE CHECK
  // The VRF must hold no route and no tree word, and have no command queued,
  // suspended or on the engine, and no count change waiting. A root is valid
  // exactly while its tree holds a word, so the tree flags catch the words
  // that a partly applied command leaves without a route count.
  logic vrf_busy;
  logic [1:0] op_trees;

  always_comb begin
    vrf_busy = engine_vrf_i.valid && engine_vrf_i.vrf == op_vrf_q;
    for (int unsigned p = 0; p < P; p++) begin
      if (suspended_vrf_i[p].valid && suspended_vrf_i[p].vrf == op_vrf_q) begin
        vrf_busy = 1'b1;
      end
      for (int unsigned q = 0; q < QUEUE_DEPTH; q++) begin
        if (queue_vrf_i[p][q].valid && queue_vrf_i[p][q].vrf == op_vrf_q) begin
          vrf_busy = 1'b1;
        end
      end
    end
    for (int unsigned d = 0; d < DELTA_DEPTH; d++) begin
      if (delta_slot_valid[d] && !delta_slot[d].tree && delta_slot[d].vrf == op_vrf_q) begin
        vrf_busy = 1'b1;
      end
    end
  end

  // Later slots hold newer root writes.
  always_comb begin
    op_trees = ram_rdata.trees;
    for (int unsigned d = 0; d < DELTA_DEPTH; d++) begin
      if (delta_slot_valid[d] && delta_slot[d].tree && delta_slot[d].vrf == op_vrf_q) begin
        op_trees[delta_slot[d].family] = delta_slot[d].root_valid;
      end
    end
  end

  // MEMORY
  logic ram_en;
  logic ram_write;
  logic [VRF_IDX_W-1:0] ram_addr;
  map_word_t ram_wdata;
  logic write_ok;

  // A VRF or partition beyond the configuration would alias onto another one.
  logic op_in_range;

  assign op_in_range = 32'(op_vrf_q) < V && 32'(write_partition_q) < P;
  assign write_ok    = op_valid_q && op_src_q == SOURCE_WRITE && ram_rdata.routes == '0 && !vrf_busy
      && op_trees == '0 && op_in_range;
  assign delta_pop = op_valid_q && op_src_q == SOURCE_DELTA;
  assign query_done = op_valid_q && op_src_q == SOURCE_QUERY;
  assign read_done = op_valid_q && op_src_q == SOURCE_READ;
  assign write_done = op_valid_q && op_src_q == SOURCE_WRITE;

  always_comb begin
    ram_en    = 1'b0;
    ram_write = 1'b0;
    ram_addr  = op_vrf_q[VRF_IDX_W-1:0];
    ram_wdata = ram_rdata;
    if (init_q) begin
      ram_en    = 1'b1;
      ram_write = 1'b1;
      ram_addr  = init_idx_q;
      ram_wdata = '0;
    end else if (write_ok) begin
      ram_en    = 1'b1;
      ram_write = 1'b1;
      ram_wdata = '{partition: write_partition_q, routes: '0, trees: '0};
    end else if (delta_pop) begin
      ram_en    = 1'b1;
      ram_write = 1'b1;
      if (delta_head.tree) begin
        ram_wdata.trees[delta_head.family] = delta_head.root_valid;
      end else if (delta_head.decrement) begin
        ram_wdata.routes = ram_rdata.routes - 1'b1;
      end else begin
        ram_wdata.routes = ram_rdata.routes + 1'b1;
      end
    end else if (issue) begin
      ram_en   = 1'b1;
      ram_addr = issue_vrf[VRF_IDX_W-1:0];
    end
  end

  hem_ram_sp #(
      .WIDTH(WORD_W),
      .DEPTH(V)
  ) u_map_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .en_i   (ram_en),
      .write_i(ram_write),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  // FAULTED FLAGS
  // Flags are kept in flops, apart from the map RAM, so that a set, a clear
  // and an answer never wait for the RAM port. A set and a clear of the same
  // VRF in one cycle leave the flag set.
  logic [V-1:0] faulted_q;
  logic         set_in_range;
  logic         clear_in_range;
  logic         set_new;
  logic         clear_old;

  assign set_in_range = 32'(fault_set_i.vrf) < V;
  assign clear_in_range = 32'(fault_clear_i.vrf) < V;
  assign set_new = fault_set_i.valid && set_in_range && !faulted_q[fault_set_i.vrf[VRF_IDX_W-1:0]];
  assign clear_old = fault_clear_i.valid && clear_in_range
      && faulted_q[fault_clear_i.vrf[VRF_IDX_W-1:0]]
      && !(fault_set_i.valid && fault_set_i.vrf == fault_clear_i.vrf);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      faulted_q     <= '0;
      fault_count_o <= '0;
      fault_event_o <= '0;
    end else begin
      if (clear_old) begin
        faulted_q[fault_clear_i.vrf[VRF_IDX_W-1:0]] <= 1'b0;
      end
      if (fault_set_i.valid && set_in_range) begin
        faulted_q[fault_set_i.vrf[VRF_IDX_W-1:0]] <= 1'b1;
      end
      fault_count_o <= fault_count_o + (VRF_W + 1)'(set_new) - (VRF_W + 1)'(clear_old);
      fault_event_o <= '{valid: set_new, vrf: fault_set_i.vrf};
    end
  end

  // SELECTED FLAG
  // The flag of the selected VRF is registered from the flags' next state, so
  // it agrees with the count in every cycle and lags only a change of the
  // selection, by one cycle.
  logic select_in_range;
  logic select_set;
  logic select_clear;
  logic fault_selected_q;

  assign select_in_range = 32'(fault_select_i) < V;
  assign select_set = fault_set_i.valid && fault_set_i.vrf == fault_select_i;
  assign select_clear = fault_clear_i.valid && fault_clear_i.vrf == fault_select_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fault_selected_q <= 1'b0;
    end else begin
      fault_selected_q <= select_in_range
          && (select_set || (faulted_q[fault_select_i[VRF_IDX_W-1:0]] && !select_clear));
    end
  end

  assign fault_selected_o = fault_selected_q;

  logic op_faulted;

  assign op_faulted = 32'(op_vrf_q) < V && faulted_q[op_vrf_q[VRF_IDX_W-1:0]];

  // ANSWERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      part_answer_o <= '0;
      map_rd_o      <= '0;
      map_wr_o      <= '0;
    end else begin
      part_answer_o <= '{
          valid: query_done,
          ok: 1'b1,
          partition: ram_rdata.partition,
          faulted: query_done && op_faulted
      };
      map_rd_o <= '{
          valid: read_done,
          ok: 1'b1,
          partition: 32'(op_vrf_q) < V ? ram_rdata.partition : '0,
          faulted: read_done && op_faulted
      };
      map_wr_o <= '{
          valid: write_done,
          ok: write_ok,
          partition: write_partition_q,
          faulted: 1'b0
      };
    end
  end

  // ASSERTIONS
  // The lint reads the reset in disable iff as a synchronous use of rst_n.
  // verilator lint_off SYNCASYNCNET
`ifndef SYNTHESIS
  int unsigned delta_room;

  always_comb begin
    delta_room = int'(delta_pop);
    for (int unsigned d = 0; d < DELTA_DEPTH; d++) begin
      delta_room += int'(!delta_slot_valid[d]);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      int'(route_delta_i.valid) + int'(root_write) <= delta_room)
  else $error("hem_vrf_map: delta queue overflow");

  assert property (@(posedge clk) disable iff (!rst_n) root_write |-> !init_q)
  else $error("hem_vrf_map: root write of VRF %0d during the init walk", mnt_root_i.vrf);

  assert property (@(posedge clk) disable iff (!rst_n) root_write |-> int'(mnt_root_i.vrf) < V)
  else $error("hem_vrf_map: root write of VRF %0d out of range", mnt_root_i.vrf);

  assert property (@(posedge clk) disable iff (!rst_n) write_ok |-> op_trees == '0)
  else $error("hem_vrf_map: map write of VRF %0d taken with a tree", op_vrf_q);

  assert property (@(posedge clk) disable iff (!rst_n)
      part_query_i.valid |-> int'(part_query_i.vrf) < V)
  else $error("hem_vrf_map: query of VRF %0d out of range", part_query_i.vrf);

  assert property (@(posedge clk) disable iff (!rst_n)
      map_wr_i.valid && !(int'(map_wr_i.vrf) < V && int'(map_wr_i.partition) < P)
      |-> ##[1:$] map_wr_o.valid && !map_wr_o.ok)
  else $error("hem_vrf_map: map write out of range not refused");

  assert property (@(posedge clk) disable iff (!rst_n)
      delta_pop && !delta_head.tree && delta_head.decrement |-> ram_rdata.routes != '0)
  else $error("hem_vrf_map: route count of VRF %0d below zero", op_vrf_q);

  assert property (@(posedge clk) disable iff (!rst_n)
      delta_pop && !delta_head.tree && !delta_head.decrement |-> ram_rdata.routes != '1)
  else $error("hem_vrf_map: route count of VRF %0d overflows", op_vrf_q);

  assert property (@(posedge clk) disable iff (!rst_n) op_rmw |-> !issue)
  else $error("hem_vrf_map: access issued into the write cycle of another");

  assert property (@(posedge clk) disable iff (!rst_n)
      int'(query_done) + int'(read_done) + int'(write_done) + int'(delta_pop) <= 1)
  else $error("hem_vrf_map: two accesses answered at once");

  assert property (@(posedge clk) disable iff (!rst_n) fault_set_i.valid |-> set_in_range)
  else $error("hem_vrf_map: fault set of VRF %0d out of range", fault_set_i.vrf);

  assert property (@(posedge clk) disable iff (!rst_n) 32'(fault_count_o) <= V)
  else $error("hem_vrf_map: %0d faulted VRFs counted", fault_count_o);

  assert property (@(posedge clk) disable iff (!rst_n)
      32'($past(fault_select_i)) < V |-> fault_selected_o == faulted_q[$past(
      fault_select_i[VRF_IDX_W-1:0]
  )])
  else $error("hem_vrf_map: selected flag differs from the flag of VRF %0d", $past(fault_select_i));

  assert property (@(posedge clk) disable iff (!rst_n)
      fault_set_i.valid && set_in_range |=> faulted_q[$past(
      fault_set_i.vrf[VRF_IDX_W-1:0]
  )])
  else $error("hem_vrf_map: fault set did not stick");
`endif
  // verilator lint_on SYNCASYNCNET

endmodule
