// Granted command, its checks and range, and the partition query of its VRF.
module hem_cmd_check
  import hem_pkg::*;
#(
    parameter hem_cfg_t CFG = HEM_CFG_FULL,
    parameter type map_req_t = hem_map_req_t,
    parameter type map_rsp_t = hem_map_rsp_t
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      grant_i,        // command granted this cycle
    input  hem_grant_t                grant_cmd_i,
    input  logic                      setup_i,        // engine in its setup state
    input  logic                      prep_i,         // engine in its prep state
    output map_req_t                  part_query_o,
    input  map_rsp_t                  part_answer_i,
    output logic       [  PART_W-1:0] part_o,
    output logic       [   VRF_W-1:0] vrf_o,
    output logic                      family_o,
    output logic       [    NH_W-1:0] next_hop_o,
    output logic       [COOKIE_W-1:0] cookie_o,
    output logic                      remove_o,
    output logic       [   LEN_W-1:0] len_o,
    output logic       [  CODE_W-1:0] tree_len_o,     // length as a tree value code
    output logic                      bad_o,
    output logic                      default_o,
    output logic                      overflow_o,
    output logic                      tree_o,         // neither default nor overflow
    output logic       [  ADDR_W-1:0] start_o,
    output logic       [  ADDR_W-1:0] bound_o,        // e+1
    output logic       [  ADDR_W-1:0] end_o,
    output logic                      bound_valid_o,
    output logic       [   KEY_W-1:0] ovf_prefix_o,
    output logic                      map_done_o,
    output logic                      map_ok_o,       // VRF belongs to the command's partition
    output logic                      map_faulted_o
);

  // COMMAND
  logic     [PART_W-1:0] part_q;
  hem_cmd_t              cmd_q;

  always_ff @(posedge clk) begin
    if (grant_i) begin
      part_q <= grant_cmd_i.partition;
      cmd_q  <= grant_cmd_i.cmd;
    end
  end

  assign part_o     = part_q;
  assign vrf_o      = cmd_q.vrf;
  assign family_o   = cmd_q.family;
  assign next_hop_o = cmd_q.next_hop;
  assign cookie_o   = cmd_q.cookie;
  assign remove_o   = cmd_q.opcode == OP_DELETE;
  assign len_o      = cmd_q.len;
  assign tree_len_o = cmd_q.len[CODE_W-1:0];

  // The walk context of a resume grant is taken by the walk control.
  logic unused_cmd;
  assign unused_cmd = ^{cmd_q.rsvd0, cmd_q.rsvd1, cmd_q.rsvd2, grant_cmd_i.ctx};

  // CHECKS AND RANGE
  logic bad;
  logic dflt;
  logic overflow;

  hem_cmd_range #(
      .CFG(CFG)
  ) u_cmd_range (
      .clk          (clk),
      .rst_n        (rst_n),
      .cmd_i        (cmd_q),
      .setup_i      (setup_i),
      .prep_i       (prep_i),
      .bad_o        (bad),
      .default_o    (dflt),
      .overflow_o   (overflow),
      .start_o      (start_o),
      .bound_o      (bound_o),
      .end_o        (end_o),
      .bound_valid_o(bound_valid_o),
      .ovf_prefix_o (ovf_prefix_o)
  );

  assign bad_o      = bad;
  assign default_o  = dflt;
  assign overflow_o = overflow;
  assign tree_o     = !dflt && !overflow;

  // PARTITION QUERY
  logic query_pending_q;
  logic map_done_q;
  logic map_ok_q;
  logic map_faulted_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      query_pending_q <= 1'b0;
      map_done_q      <= 1'b0;
      map_ok_q        <= 1'b0;
      map_faulted_q   <= 1'b0;
    end else if (prep_i) begin
      query_pending_q <= !bad;
      map_done_q      <= 1'b0;
      map_ok_q        <= 1'b0;
    end else if (query_pending_q && part_answer_i.valid) begin
      query_pending_q <= 1'b0;
      map_done_q      <= 1'b1;
      map_ok_q        <= part_answer_i.ok && part_answer_i.partition == part_q;
      map_faulted_q   <= part_answer_i.faulted;
    end
  end

  always_comb begin
    part_query_o           = '0;
    part_query_o.valid     = query_pending_q;
    part_query_o.vrf       = cmd_q.vrf;
    part_query_o.partition = '0;
  end

  assign map_done_o    = map_done_q;
  assign map_ok_o      = map_ok_q;
  assign map_faulted_o = map_faulted_q;

  // ASSERTIONS
  // Lint reads the reset in disable iff as a synchronous use of rst_n.
  // verilator lint_off SYNCASYNCNET
`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n)
      part_query_o.valid && !part_answer_i.valid |=> part_query_o.valid && $stable(
      part_query_o
  ))
  else $error("hem_cmd_check: partition query dropped");

  assert property (@(posedge clk) disable iff (!rst_n) grant_i |-> !query_pending_q)
  else $error("hem_cmd_check: command granted while its query is pending");
`endif
  // verilator lint_on SYNCASYNCNET

endmodule
