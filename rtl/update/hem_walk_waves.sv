// Range walk waves: probes, maintenance reads, node writes and the leaf write buffer.
module hem_walk_waves
  import hem_pkg::*;
#(
    parameter hem_cfg_t CFG = HEM_CFG_FULL,
    localparam int unsigned LANES = 2
) (
    input logic clk,
    input logic rst_n,
    input hem_walk_req_t req_i,
    input logic [LANES-1:0][ADDR_W-1:0] key_i,
    input logic [LANES-1:0][CODE_W-1:0] code_i,
    input logic probe_second_i,  // lane 1 probes too
    input logic [LANES-1:0][MAX_STAGES-1:0] pend_i,  // nodes still to write
    input logic [LANES-1:0] leaf_pend_i,  // leaves of the batch to write
    input logic [LANES-1:0][MAX_STAGES-1:0][PTR_W-1:0] ptr_i,
    input hem_node_t [LANES-1:0][MAX_STAGES-1:0] node_i,
    input logic [STAGE_W-1:0] read_stage_i,
    input logic [PTR_W-1:0] read_ptr_i,
    input logic build_i,  // load the next write wave
    input logic leaf_load_i,  // buffer the batch's leaves
    input logic leaf_capture_i,  // copy the leaf words
    input logic leaf_offer_i,  // a leaf write may go now
    input logic probe_i,
    input logic write_i,
    input logic read_i,
    input logic offer_next_i,  // a state that offers a wave in the next cycle
    output logic valid_o,
    output logic soon_o,  // a wave is on offer in the next cycle, besides the one now
    input logic ready_i,
    output hem_wave_t wave_o,
    output logic probe_accept_o,
    output logic write_accept_o,
    output logic read_accept_o,
    output logic leaf_accept_o,
    output logic leaf_idle_o,
    output logic [LANES-1:0][MAX_STAGES-1:0] picked_o  // nodes of the write wave
);

  localparam int unsigned LEAF_STAGE = CFG.stages - 1;

  // WRITE WAVES
  // Each wave takes up to WAVE_WRITES pending nodes of distinct stages, lane
  // 0 first. Two leaves of one batch share a memory and go in two waves.
  hem_wave_t                             write_wave_q;
  logic      [LANES-1:0][MAX_STAGES-1:0] picked_q;
  logic      [LANES-1:0][MAX_STAGES-1:0] picked;
  hem_wave_t                             write_wave;

  always_comb begin
    int unsigned taken;
    logic lane;
    taken      = 0;
    lane       = 1'b0;
    picked     = '0;
    write_wave = '0;
    for (int unsigned stage = 0; stage < MAX_STAGES; stage++) begin
      lane = !pend_i[0][stage];
      if (taken < WAVE_WRITES && (pend_i[0][stage] || pend_i[1][stage])) begin
        picked[lane][stage] = 1'b1;
        write_wave.ops[taken] = '{
            valid: 1'b1,
            op: MNT_WRITE,
            target: TGT_NODE,
            family: req_i.family,
            stage: STAGE_W'(stage),
            addr: ptr_i[lane][stage],
            node: node_i[lane][stage],
            root: '0,
            dflt: '0,
            ovf: '0
        };
        taken++;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      picked_q <= '0;
    end else if (build_i) begin
      picked_q <= picked;
    end
  end

  always_ff @(posedge clk) begin
    if (build_i) begin
      write_wave_q <= write_wave;
    end
  end

  assign picked_o = picked_q;

  // READ WAVE
  hem_wave_t read_wave;

  always_comb begin
    read_wave = '0;
    read_wave.ops[0].valid = 1'b1;
    read_wave.ops[0].op = MNT_READ;
    read_wave.ops[0].target = TGT_NODE;
    read_wave.ops[0].family = req_i.family;
    read_wave.ops[0].stage = read_stage_i;
    read_wave.ops[0].addr = read_ptr_i;
  end

  // PROBE WAVE
  hem_wave_t probe_wave;

  always_comb begin
    probe_wave = '0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      probe_wave.probe[lane] = '{
          valid: lane == 0 || probe_second_i,
          sibling: 1'b0,
          wave: '0,
          vrf: req_i.vrf,
          family: req_i.family,
          key: request_key(CFG, req_i.family, key_i[lane]),
          code: code_i[lane]
      };
    end
  end

  // LEAF WRITES
  // When a batch needs writes in its leaves only, the leaves are copied here
  // and the next batch is probed first. Their writes follow in the frames
  // that the next probe spends in the lanes, so a leaf costs about two frames
  // instead of three.
  logic         [LANES-1:0] leaf_pend_q;
  hem_wave_op_t [LANES-1:0] leaf_op_q;
  logic                     leaf_hold_q;  // a leaf write is on offer
  logic                     leaf_lane_q;
  logic                     leaf_start;
  hem_wave_t                leaf_wave;

  always_comb begin
    leaf_wave = '0;
    leaf_wave.ops[0] = leaf_op_q[leaf_lane_q];
  end

  // An offered wave is held until taken. A leaf write is put on offer only
  // while the probe waits in the lanes, so the probe of the next batch goes
  // ahead of it.
  assign leaf_start = !leaf_hold_q && leaf_pend_q != '0 && leaf_offer_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      leaf_pend_q <= '0;
      leaf_hold_q <= 1'b0;
      leaf_lane_q <= 1'b0;
    end else begin
      if (leaf_load_i) begin
        leaf_pend_q <= leaf_pend_i;
      end else if (leaf_accept_o) begin
        leaf_pend_q[leaf_lane_q] <= 1'b0;
      end
      if (leaf_start) begin
        leaf_hold_q <= 1'b1;
        leaf_lane_q <= !leaf_pend_q[0];
      end else if (leaf_accept_o) begin
        leaf_hold_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (leaf_capture_i) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        leaf_op_q[lane] <= '{
            valid: 1'b1,
            op: MNT_WRITE,
            target: TGT_NODE,
            family: req_i.family,
            stage: STAGE_W'(LEAF_STAGE),
            addr: ptr_i[lane][LEAF_STAGE],
            node: node_i[lane][LEAF_STAGE],
            root: '0,
            dflt: '0,
            ovf: '0
        };
      end
    end
  end

  assign leaf_idle_o = leaf_pend_q == '0 && !leaf_hold_q;

  // OFFER
  logic accept;

  assign valid_o = leaf_hold_q || probe_i || write_i || read_i;
  always_comb begin
    if (leaf_hold_q) begin
      wave_o = leaf_wave;
    end else if (write_i) begin
      wave_o = write_wave_q;
    end else if (read_i) begin
      wave_o = read_wave;
    end else begin
      wave_o = probe_wave;
    end
  end

  assign accept         = valid_o && ready_i;
  assign probe_accept_o = accept && !leaf_hold_q && probe_i;
  assign write_accept_o = accept && !leaf_hold_q && write_i;
  assign read_accept_o  = accept && !leaf_hold_q && read_i;
  assign leaf_accept_o  = accept && leaf_hold_q;

  // A held leaf write hides the wave of the state behind it, so either counts.
  // The wave on offer now is left out of the hint, because it stays on offer
  // only if the ready, an input, does not take it.
  assign soon_o = leaf_start || (leaf_hold_q && (probe_i || write_i || read_i)) || offer_next_i;

  logic unused_ok;
  assign unused_ok = ^{req_i.from, req_i.to, req_i.below, req_i.len, req_i.value, req_i.frames};

  // ASSERTIONS
  // Lint reads the reset in disable iff as a synchronous use of rst_n.
  // verilator lint_off SYNCASYNCNET
`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({probe_i, write_i, read_i}))
  else $error("hem_walk_waves: more than one wave kind offered");

  assert property (@(posedge clk) disable iff (!rst_n) leaf_load_i |-> leaf_idle_o)
  else $error("hem_walk_waves: leaves buffered over leaf writes still pending");

  assert property (@(posedge clk) disable iff (!rst_n) valid_o && !ready_i |=> valid_o && $stable(
      wave_o
  ))
  else $error("hem_walk_waves: wave changed before it was accepted");
`endif
  // verilator lint_on SYNCASYNCNET

endmodule
