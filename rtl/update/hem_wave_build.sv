// Assembly of the engine's probe and write waves from its held command state.
module hem_wave_build
  import hem_pkg::*;
#(
    parameter hem_cfg_t CFG = HEM_CFG_FULL
) (
    input logic clk,
    input logic rst_n,
    input logic probe_i,  // build the probe wave
    input logic default_i,
    input logic overflow_i,
    input logic remove_i,
    input logic [VRF_W-1:0] vrf_i,
    input logic family_i,
    input logic [LEN_W-1:0] len_i,
    input logic [NH_W-1:0] next_hop_i,
    input logic [ADDR_W-1:0] start_i,
    input logic [ADDR_W-1:0] bound_i,
    input logic bound_valid_i,
    input logic [KEY_W-1:0] ovf_prefix_i,
    input logic write_node_i,
    input logic write_root_i,
    input logic root_valid_i,
    input logic write_default_i,
    input logic write_ovf_i,
    input logic [PTR_W-1:0] node_ptr_i,
    input hem_node_t node_i,
    input logic [OVF_IDX_W-1:0] ovf_index_i,
    input logic read_i,  // build a wave of sibling reads
    input logic [MAX_STAGES-1:0] read_pending_i,
    input logic [MAX_STAGES-1:0][PTR_W-1:0] read_ptr_i,
    output logic [MAX_STAGES-1:0] read_pick_o,
    input logic tree_i,  // build a wave of the tree edit
    input logic [MAX_STAGES-1:0] left_pending_i,
    input logic [MAX_STAGES-1:0] right_pending_i,
    input logic new_root_pending_i,
    input logic link_pending_i,
    input logic link_root_i,  // link through the root table
    input logic inner_pending_i,  // goes with the link
    input logic inner_alone_i,  // goes first, in a wave of its own
    input logic [STAGE_W-1:0] inner_stage_i,
    input logic [PTR_W-1:0] inner_ptr_i,
    input hem_node_t inner_node_i,
    output logic inner_pick_o,
    input hem_node_t [MAX_STAGES-1:0] left_node_i,
    input hem_node_t [MAX_STAGES-1:0] right_node_i,
    input logic [MAX_STAGES-1:0][PTR_W-1:0] left_ptr_i,
    input logic [MAX_STAGES-1:0][PTR_W-1:0] right_ptr_i,
    input logic [STAGE_W-1:0] top_stage_i,  // node rewritten in place
    input logic [PTR_W-1:0] top_ptr_i,
    input hem_node_t new_root_i,
    input logic [STAGE_W-1:0] new_root_stage_i,
    input logic [PTR_W-1:0] new_root_ptr_i,
    input logic [STAGE_W-1:0] root_link_stage_i,
    input logic [PTR_W-1:0] root_link_ptr_i,
    output logic [MAX_STAGES-1:0] left_pick_o,
    output logic [MAX_STAGES-1:0] right_pick_o,
    output logic new_root_pick_o,
    output logic link_pick_o,
    output hem_wave_t wave_o
);

  localparam int unsigned LEAF_STAGE = CFG.stages - 1;

  logic [ KEY_W-1:0] start_key;
  logic [ KEY_W-1:0] bound_key;
  logic [CODE_W-1:0] code;

  assign start_key = request_key(CFG, family_i, start_i);
  assign bound_key = request_key(CFG, family_i, bound_valid_i ? bound_i : start_i);
  assign code      = len_i[CODE_W-1:0];

  // TREE EDIT PICKS
  // Shadow words go first, deepest stage first, at most one per memory and
  // three per wave. The link write waits until it can go with the last of
  // them or after them.
  hem_wave_op_t [WAVE_WRITES-1:0] tree_ops;

  function automatic hem_wave_op_t node_write(logic family, logic [STAGE_W-1:0] stage,
                                              logic [PTR_W-1:0] ptr, hem_node_t node);
    hem_wave_op_t op;
    op        = '0;
    op.valid  = 1'b1;
    op.op     = MNT_WRITE;
    op.target = TGT_NODE;
    op.family = family;
    op.stage  = stage;
    op.addr   = ptr;
    op.node   = node;
    return op;
  endfunction

  always_comb begin
    logic        [MAX_STAGES-1:0] busy;
    int unsigned                  taken;
    logic                         rest;

    read_pick_o     = '0;
    left_pick_o     = '0;
    right_pick_o    = '0;
    new_root_pick_o = 1'b0;
    link_pick_o     = 1'b0;
    inner_pick_o    = 1'b0;
    tree_ops        = '0;
    busy            = '0;
    taken           = 0;

    for (int stage = MAX_STAGES - 1; stage >= 0; stage--) begin
      if (read_i && read_pending_i[stage] && taken < WAVE_WRITES) begin
        read_pick_o[stage] = 1'b1;
        tree_ops[taken] = node_write(family_i, STAGE_W'(stage), read_ptr_i[stage], '0);
        tree_ops[taken].op = MNT_READ;
        taken++;
      end
    end
    // A node off the cascade's path may share a memory with a node the
    // cascade writes, so it takes a wave alone. Only its count changes.
    if (!read_i && inner_alone_i && inner_pending_i) begin
      inner_pick_o = 1'b1;
      tree_ops[0]  = node_write(family_i, inner_stage_i, inner_ptr_i, inner_node_i);
      taken        = WAVE_WRITES;
    end
    for (int stage = MAX_STAGES - 1; stage >= 0; stage--) begin
      if (left_pending_i[stage] && taken < WAVE_WRITES) begin
        left_pick_o[stage] = 1'b1;
        busy[stage] = 1'b1;
        tree_ops[taken] =
            node_write(family_i, STAGE_W'(stage), left_ptr_i[stage], left_node_i[stage]);
        taken++;
      end
    end
    for (int stage = MAX_STAGES - 1; stage >= 0; stage--) begin
      if (right_pending_i[stage] && !busy[stage] && taken < WAVE_WRITES) begin
        right_pick_o[stage] = 1'b1;
        busy[stage] = 1'b1;
        tree_ops[taken] =
            node_write(family_i, STAGE_W'(stage), right_ptr_i[stage], right_node_i[stage]);
        taken++;
      end
    end
    if (new_root_pending_i && taken < WAVE_WRITES) begin
      new_root_pick_o = 1'b1;
      tree_ops[taken] = node_write(family_i, new_root_stage_i, new_root_ptr_i, new_root_i);
      taken++;
    end

    rest = left_pending_i != left_pick_o || right_pending_i != right_pick_o ||
        new_root_pending_i != new_root_pick_o;
    if (link_pending_i && !rest && taken + 32'(inner_pending_i) < WAVE_WRITES) begin
      link_pick_o = 1'b1;
      if (inner_pending_i) begin
        inner_pick_o = 1'b1;
        tree_ops[taken] = node_write(family_i, inner_stage_i, inner_ptr_i, inner_node_i);
        taken++;
      end
      if (link_root_i) begin
        tree_ops[taken] = '0;
        tree_ops[taken].valid = 1'b1;
        tree_ops[taken].op = MNT_WRITE;
        tree_ops[taken].target = TGT_ROOT;
        tree_ops[taken].family = family_i;
        tree_ops[taken].stage = root_link_stage_i;
        tree_ops[taken].addr = PTR_W'(vrf_i);
        tree_ops[taken].root = '{valid: 1'b1, stage: root_link_stage_i, ptr: root_link_ptr_i};
      end else begin
        tree_ops[taken] = node_write(family_i, top_stage_i, top_ptr_i, left_node_i[top_stage_i]);
      end
    end
  end

  always_comb begin
    wave_o = '0;
    if (tree_i || read_i) begin
      wave_o.ops = tree_ops;
    end else if (probe_i) begin
      // PROBES
      // Lane 1 repeats lane 0's probe when the route ends at the top of
      // the address space.
      if (default_i) begin
        // Both lanes read the default word, one copy each.
        for (int lane = 0; lane < 2; lane++) begin
          wave_o.probe[lane] = '{
              valid: 1'b1,
              sibling: 1'b0,
              wave: '0,
              vrf: vrf_i,
              family: family_i,
              key: '0,
              code: '0
          };
        end
      end else if (overflow_i) begin
        wave_o.ovf_probe = '{
            valid: 1'b1,
            wave: '0,
            vrf: vrf_i,
            prefix: ovf_prefix_i,
            len: len_i
        };
      end else begin
        wave_o.probe[0] = '{
            valid: 1'b1,
            sibling: 1'b0,
            wave: '0,
            vrf: vrf_i,
            family: family_i,
            key: start_key,
            code: code
        };
        wave_o.probe[1] = '{
            valid: 1'b1,
            sibling: 1'b0,
            wave: '0,
            vrf: vrf_i,
            family: family_i,
            key: bound_key,
            code: bound_valid_i ? '0 : code
        };
      end
    end else begin
      // WRITES
      // Op 0 carries the node, default or overflow write and op 1 the root
      // write, so the two never meet on one memory.
      wave_o.ops[0].op     = MNT_WRITE;
      wave_o.ops[0].family = family_i;
      if (write_node_i) begin
        wave_o.ops[0].valid  = 1'b1;
        wave_o.ops[0].target = TGT_NODE;
        wave_o.ops[0].stage  = STAGE_W'(LEAF_STAGE);
        wave_o.ops[0].addr   = node_ptr_i;
        wave_o.ops[0].node   = node_i;
      end else if (write_default_i) begin
        wave_o.ops[0].valid  = 1'b1;
        wave_o.ops[0].target = TGT_DEFAULT;
        wave_o.ops[0].addr   = PTR_W'(vrf_i);
        wave_o.ops[0].dflt   = '{valid: !remove_i, next_hop: remove_i ? '0 : next_hop_i};
      end else if (write_ovf_i) begin
        wave_o.ops[0].valid  = 1'b1;
        wave_o.ops[0].target = TGT_OVF;
        wave_o.ops[0].addr   = PTR_W'(ovf_index_i);
        if (!remove_i) begin
          wave_o.ops[0].ovf = '{
              valid: 1'b1,
              vrf: vrf_i,
              prefix: ovf_prefix_i,
              len: len_i,
              next_hop: next_hop_i
          };
        end
      end
      wave_o.ops[1].op     = MNT_WRITE;
      wave_o.ops[1].family = family_i;
      wave_o.ops[1].target = TGT_ROOT;
      if (write_root_i) begin
        wave_o.ops[1].valid = 1'b1;
        wave_o.ops[1].addr  = PTR_W'(vrf_i);
        if (root_valid_i) begin
          wave_o.ops[1].stage = STAGE_W'(LEAF_STAGE);
          wave_o.ops[1].root  = '{valid: 1'b1, stage: STAGE_W'(LEAF_STAGE), ptr: node_ptr_i};
        end
      end
    end
  end

  // The clock and reset serve the assertions only.
  logic unused_clock;
  assign unused_clock = ^{clk, rst_n};

  // ASSERTIONS
  // Lint reads the reset in disable iff as a synchronous use of rst_n.
  // verilator lint_off SYNCASYNCNET
`ifndef SYNTHESIS
  // Op 0 takes one of the node, default and overflow writes, so a second one
  // would be dropped without a trace.
  assert property (@(posedge clk) disable iff (!rst_n) !probe_i && !tree_i && !read_i |-> $onehot0(
      {write_node_i, write_default_i, write_ovf_i}
  ))
  else $error("hem_wave_build: more than one write for operation 0");

  assert property (@(posedge clk) disable iff (!rst_n)
      !tree_i && !read_i |-> !(wave_o.ops[0].valid && wave_o.ops[1].valid
      && wave_o.ops[0].target == wave_o.ops[1].target) && !wave_o.ops[WAVE_WRITES-1].valid)
  else $error("hem_wave_build: two operations on one memory");

  assert property (@(posedge clk) disable iff (!rst_n) (left_pick_o & right_pick_o) == '0)
  else $error("hem_wave_build: both halves of one stage in a wave");

  assert property (@(posedge clk) disable iff (!rst_n)
      tree_i && (left_pending_i != '0 || right_pending_i != '0 || new_root_pending_i || link_pending_i)
      |-> wave_o.ops[0].valid)
  else $error("hem_wave_build: tree wave with nothing picked");

  // Shadow words are written in the linking wave or an earlier one.
  assert property (@(posedge clk) disable iff (!rst_n)
      tree_i && link_pick_o |-> left_pending_i == left_pick_o && right_pending_i == right_pick_o
      && new_root_pending_i == new_root_pick_o)
  else $error("hem_wave_build: link written before its shadow words");

  assert property (@(posedge clk) disable iff (!rst_n)
      !probe_i || tree_i || read_i |-> !wave_o.probe[0].valid && !wave_o.probe[1].valid && !wave_o.ovf_probe.valid)
  else $error("hem_wave_build: probe in a write wave");

  assert property (@(posedge clk) disable iff (!rst_n)
      probe_i && !tree_i && !read_i |-> !wave_o.ops[0].valid && !wave_o.ops[1].valid)
  else $error("hem_wave_build: write in a probe wave");

  assert property (@(posedge clk) disable iff (!rst_n)
      !probe_i && !tree_i && !read_i && write_root_i && root_valid_i |-> write_node_i)
  else $error("hem_wave_build: new root without its leaf in the same wave");
`endif
  // verilator lint_on SYNCASYNCNET

endmodule
