// Assembly of the engine's probe and write waves from its held command state.
module hem_wave_build
  import hem_pkg::*;
#(
    parameter hem_cfg_t CFG = HEM_CFG_FULL
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      probe_i,          // build the probe wave
    input  logic                      default_i,
    input  logic                      overflow_i,
    input  logic                      remove_i,
    input  logic      [    VRF_W-1:0] vrf_i,
    input  logic                      family_i,
    input  logic      [    LEN_W-1:0] len_i,
    input  logic      [     NH_W-1:0] next_hop_i,
    input  logic      [   ADDR_W-1:0] start_i,
    input  logic      [   ADDR_W-1:0] bound_i,
    input  logic                      bound_valid_i,
    input  logic      [    KEY_W-1:0] ovf_prefix_i,
    input  logic                      write_node_i,
    input  logic                      write_root_i,
    input  logic                      root_valid_i,
    input  logic                      write_default_i,
    input  logic                      write_ovf_i,
    input  logic      [    PTR_W-1:0] node_ptr_i,
    input  hem_node_t                 node_i,
    input  logic      [OVF_IDX_W-1:0] ovf_index_i,
    output hem_wave_t                 wave_o
);

  localparam int unsigned LEAF_STAGE = CFG.stages - 1;

  function automatic logic [KEY_W-1:0] request_key(logic family, logic [ADDR_W-1:0] addr);
    logic [KEY_W-1:0] key;
    key = '0;
    if (family) begin
      key[KEY_W-1-:CFG.key_w6] = addr[CFG.key_w6-1:0];
    end else begin
      key[CFG.key_w4-1:0] = addr[CFG.key_w4-1:0];
    end
    return key;
  endfunction

  logic [ KEY_W-1:0] start_key;
  logic [ KEY_W-1:0] bound_key;
  logic [CODE_W-1:0] code;

  assign start_key = request_key(family_i, start_i);
  assign bound_key = request_key(family_i, bound_valid_i ? bound_i : start_i);
  assign code      = len_i[CODE_W-1:0];

  always_comb begin
    wave_o = '0;
    if (probe_i) begin
      // PROBES
      // Lane 1 repeats lane 0's probe when the route ends at the top of
      // the address space.
      if (default_i) begin
        wave_o.probe[0] = '{valid: 1'b1, wave: '0, vrf: vrf_i, family: family_i, key: '0, code: '0};
      end else if (overflow_i) begin
        wave_o.ovf_probe = '{valid: 1'b1, wave: '0, vrf: vrf_i, prefix: ovf_prefix_i, len: len_i};
      end else begin
        wave_o.probe[0] = '{
            valid: 1'b1,
            wave: '0,
            vrf: vrf_i,
            family: family_i,
            key: start_key,
            code: code
        };
        wave_o.probe[1] = '{
            valid: 1'b1,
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
  assert property (@(posedge clk) disable iff (!rst_n) !probe_i |-> $onehot0(
      {write_node_i, write_default_i, write_ovf_i}
  ))
  else $error("hem_wave_build: more than one write for operation 0");

  assert property (@(posedge clk) disable iff (!rst_n)
      !(wave_o.ops[0].valid && wave_o.ops[1].valid && wave_o.ops[0].target == wave_o.ops[1].target)
      && !wave_o.ops[WAVE_WRITES-1].valid)
  else $error("hem_wave_build: two operations on one memory");

  assert property (@(posedge clk) disable iff (!rst_n)
      !probe_i |-> !wave_o.probe[0].valid && !wave_o.probe[1].valid && !wave_o.ovf_probe.valid)
  else $error("hem_wave_build: probe in a write wave");

  assert property (@(posedge clk) disable iff (!rst_n)
      probe_i |-> !wave_o.ops[0].valid && !wave_o.ops[1].valid)
  else $error("hem_wave_build: write in a probe wave");

  assert property (@(posedge clk) disable iff (!rst_n)
      !probe_i && write_root_i && root_valid_i |-> write_node_i)
  else $error("hem_wave_build: new root without its leaf in the same wave");
`endif
  // verilator lint_on SYNCASYNCNET

endmodule
