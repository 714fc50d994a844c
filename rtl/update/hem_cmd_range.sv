// Command checks and the address range [s, e+1] of a route, over two cycles.
module hem_cmd_range
  import hem_pkg::*;
#(
    parameter hem_cfg_t CFG = HEM_CFG_FULL
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  hem_cmd_t              cmd_i,          // held from setup_i on
    input  logic                  setup_i,
    input  logic                  prep_i,         // the cycle after setup_i
    output logic                  bad_o,          // opcode, length or VRF out of range
    output logic                  default_o,      // length 0
    output logic                  overflow_o,     // IPv6 beyond the tree key
    output logic     [ADDR_W-1:0] start_o,
    output logic     [ADDR_W-1:0] bound_o,        // e+1
    output logic     [ADDR_W-1:0] end_o,          // e
    output logic                  bound_valid_o,  // e is not all ones
    output logic     [ KEY_W-1:0] ovf_prefix_o
);

  // LIMITS
  // Lengths are checked against the host's address widths. A configuration
  // with narrower keys refuses what it cannot hold.
  localparam int unsigned V4_HOST_LEN = 32;
  localparam int unsigned V6_HOST_LEN = 128;
  localparam int unsigned V4_MAX_LEN = (CFG.key_w4 < V4_HOST_LEN) ? CFG.key_w4 : V4_HOST_LEN;
  localparam int unsigned V6_MAX_LEN = (CFG.ovf_key_w < V6_HOST_LEN) ? CFG.ovf_key_w : V6_HOST_LEN;
  localparam logic [ADDR_W-1:0] V4_ADDR_MASK = {ADDR_W{1'b1}} >> (ADDR_W - CFG.key_w4);
  localparam logic [ADDR_W-1:0] V6_ADDR_MASK = {ADDR_W{1'b1}} >> (ADDR_W - CFG.key_w6);

  // CHECKS AND START
  logic              bad;
  logic [ADDR_W-1:0] tree_addr;
  logic [ADDR_W-1:0] low_mask;
  logic [ LEN_W-1:0] tree_width;
  logic [ LEN_W-1:0] span;

  always_comb begin
    logic op_ok;
    logic len_ok;
    logic vrf_ok;
    op_ok  = cmd_i.opcode == OP_INSERT || cmd_i.opcode == OP_DELETE;
    len_ok = cmd_i.family ? cmd_i.len <= LEN_W'(V6_MAX_LEN) : cmd_i.len <= LEN_W'(V4_MAX_LEN);
    vrf_ok = 32'(cmd_i.vrf) < CFG.vrfs;
    bad    = !(op_ok && len_ok && vrf_ok);

    if (cmd_i.family) begin
      tree_addr  = ADDR_W'(cmd_i.prefix[KEY_W-1-:CFG.key_w6]);
      tree_width = LEN_W'(CFG.key_w6);
    end else begin
      tree_addr  = ADDR_W'(cmd_i.prefix[CFG.key_w4-1:0]);
      tree_width = LEN_W'(CFG.key_w4);
    end
    span     = tree_width - cmd_i.len;
    low_mask = ~({ADDR_W{1'b1}} << span);
  end

  logic [ADDR_W-1:0] low_mask_q;

  always_ff @(posedge clk) begin
    if (setup_i) begin
      bad_o        <= bad;
      default_o    <= cmd_i.len == '0;
      overflow_o   <= cmd_i.family && cmd_i.len > LEN_W'(CFG.key_w6);
      start_o      <= tree_addr & ~low_mask;
      low_mask_q   <= low_mask;
      ovf_prefix_o <= cmd_i.prefix & ~({KEY_W{1'b1}} >> cmd_i.len);
    end
  end

  // END PLUS ONE
  logic [ADDR_W-1:0] end_addr;

  assign end_addr = start_o | low_mask_q;

  always_ff @(posedge clk) begin
    if (prep_i) begin
      bound_o       <= end_addr + 1'b1;
      end_o         <= end_addr;
      bound_valid_o <= end_addr != (cmd_i.family ? V6_ADDR_MASK : V4_ADDR_MASK);
    end
  end

  logic unused_cmd;
  assign unused_cmd = ^{cmd_i.cookie, cmd_i.next_hop, cmd_i.rsvd0, cmd_i.rsvd1, cmd_i.rsvd2};

  // The reset serves the assertions only.
  logic unused_reset;
  assign unused_reset = rst_n;

  // ASSERTIONS
  // Lint reads the reset in disable iff as a synchronous use of rst_n.
  // verilator lint_off SYNCASYNCNET
`ifndef SYNTHESIS
  logic [ADDR_W-1:0] family_mask;

  assign family_mask = cmd_i.family ? V6_ADDR_MASK : V4_ADDR_MASK;

  assert property (@(posedge clk) disable iff (!rst_n) prep_i |-> $past(setup_i))
  else $error("hem_cmd_range: prep without setup in the cycle before");

  // A range that ends at the all-ones address has no e+1 inside the key, so
  // its bound must be marked invalid.
  assert property (@(posedge clk) disable iff (!rst_n)
      prep_i && !bad_o && !overflow_o |=> bound_valid_o == ((bound_o & family_mask) != '0))
  else $error("hem_cmd_range: bound valid disagrees with the end of the range");

  assert property (@(posedge clk) disable iff (!rst_n)
      prep_i && !bad_o && !overflow_o |=> !bound_valid_o || bound_o > start_o)
  else $error("hem_cmd_range: bound not above the start");

  assert property (@(posedge clk) disable iff (!rst_n) setup_i |=> !(default_o && overflow_o))
  else $error("hem_cmd_range: command both default and overflow");
`endif
  // verilator lint_on SYNCASYNCNET

endmodule
