// One lookup lane: ingress, root table, level stages and result.
module hem_lane
  import hem_pkg::*;
#(
    parameter hem_cfg_t CFG = HEM_CFG_FULL,
    parameter type req_t = hem_req_t,
    parameter type rsp_t = hem_rsp_t,
    localparam int unsigned SLOT_W = $clog2(CFG.frame_len)
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic             [SLOT_W-1:0]                 slot_i,
    input  logic                                          init_done_i,
    input  logic                                          req_valid_i,
    output logic                                          req_ready_o,
    input  req_t                                          req_i,
    output logic                                          rsp_valid_o,
    output rsp_t                                          rsp_o,
    input  hem_probe_t                                    probe_i,
    output hem_probe_rsp_t                                probe_rsp_o,
    input  hem_mnt_root_t                                 mnt_root_i,
    output hem_tap_root_t                                 tap_root_o,
    input  hem_mnt_default_t                              mnt_default_i,
    output hem_tap_default_t                              tap_default_o,
    // Maintenance ports of stages past the configured depth are ignored.
    /* verilator lint_off UNUSEDSIGNAL */
    input  hem_mnt_node_t    [       1:0][MAX_STAGES-1:0] mnt_node_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output hem_tap_node_t    [       1:0][MAX_STAGES-1:0] tap_node_o,
    output hem_ovf_query_t                                ovf_query_o,
    input  hem_ovf_result_t                               ovf_result_i,
    output hem_ecc_event_t   [ECC_EVENTS-1:0]             ecc_event_o
);

  localparam int unsigned STAGES = CFG.stages;
  localparam int unsigned MERGE_CYCLE = off_stage(STAGES);
  localparam int unsigned SIDE_DELAY = off_default(CFG) - OFF_STAGE0;
  localparam int unsigned OVF_DELAY = MERGE_CYCLE - (OFF_OVF + OVF_CYCLES);

  // INGRESS
  hem_pipe_t [ STAGES:0] pipe;
  logic      [TAG_W-1:0] tag;

  hem_lane_ingress #(
      .CFG  (CFG),
      .req_t(req_t)
  ) u_ingress (
      .clk        (clk),
      .rst_n      (rst_n),
      .slot_i     (slot_i),
      .init_done_i(init_done_i),
      .req_valid_i(req_valid_i),
      .req_ready_o(req_ready_o),
      .req_i      (req_i),
      .probe_i    (probe_i),
      .mnt_root_i (mnt_root_i),
      .tap_root_o (tap_root_o),
      .ovf_query_o(ovf_query_o),
      .pipe_o     (pipe[0]),
      .tag_o      (tag),
      .ecc_event_o(ecc_event_o[ECC_EVENT_ROOT])
  );

  // LEVEL STAGES
  for (genvar s = 0; s < MAX_STAGES; s++) begin : g_stage
    if (s < STAGES) begin : g_used
      hem_mnt_node_t [1:0] stage_mnt;
      hem_tap_node_t [1:0] stage_tap;

      assign stage_mnt = {mnt_node_i[FAM_V6][s], mnt_node_i[FAM_V4][s]};

      hem_level_stage #(
          .CFG  (CFG),
          .STAGE(s)
      ) u_stage (
          .clk   (clk),
          .rst_n (rst_n),
          .pipe_i(pipe[s]),
          .pipe_o(pipe[s+1]),
          .mnt_i      (stage_mnt),
          .tap_o      (stage_tap),
          .ecc_event_o(ecc_event_o[s])
      );

      assign tap_node_o[FAM_V4][s] = stage_tap[FAM_V4];
      assign tap_node_o[FAM_V6][s] = stage_tap[FAM_V6];
    end else begin : g_unused
      assign tap_node_o[FAM_V4][s] = '0;
      assign tap_node_o[FAM_V6][s] = '0;
      assign ecc_event_o[s] = '0;
    end
  end

  // SIDE RECORD
  // The tag does not travel in the pipeline record, so it follows in a delay
  // line together with the fields the default table read needs.
  typedef struct packed {
    logic             valid;
    logic             probe;
    logic             family;
    logic [VRF_W-1:0] vrf;
    logic [TAG_W-1:0] tag;
  } side_t;

  side_t side_first;
  side_t side_default;

  assign side_first = '{
          valid: pipe[0].valid,
          probe: pipe[0].probe,
          family: pipe[0].family,
          vrf: pipe[0].vrf,
          tag: tag
      };

  hem_delay_line #(
      .WIDTH($bits(side_t)),
      .DEPTH(SIDE_DELAY)
  ) u_side_delay (
      .clk   (clk),
      .rst_n (rst_n),
      .data_i(side_first),
      .data_o(side_default)
  );

  // OVERFLOW RESULT
  hem_ovf_result_t ovf_merge;

  hem_delay_line #(
      .WIDTH($bits(hem_ovf_result_t)),
      .DEPTH(OVF_DELAY)
  ) u_ovf_delay (
      .clk   (clk),
      .rst_n (rst_n),
      .data_i(ovf_result_i),
      .data_o(ovf_merge)
  );

  // RESULT
  hem_lane_result #(
      .CFG  (CFG),
      .rsp_t(rsp_t)
  ) u_result (
      .clk          (clk),
      .rst_n        (rst_n),
      .side_valid_i (side_default.valid),
      .side_probe_i (side_default.probe),
      .side_family_i(side_default.family),
      .side_vrf_i   (side_default.vrf),
      .side_tag_i   (side_default.tag),
      .mnt_default_i(mnt_default_i),
      .pipe_i       (pipe[STAGES]),
      .ovf_result_i (ovf_merge),
      .probe_rsp_o  (probe_rsp_o),
      .tap_default_o(tap_default_o),
      .rsp_valid_o  (rsp_valid_o),
      .rsp_o        (rsp_o),
      .ecc_event_o  (ecc_event_o[ECC_EVENT_DEFAULT])
  );


  // ASSERTIONS
  // The reset in disable iff looks like a synchronous use of rst_n to lint.
  // verilator lint_off SYNCASYNCNET
`ifndef SYNTHESIS
  localparam int unsigned LATENCY = lookup_latency(CFG);

  initial begin
    assert (STAGES >= 1 && STAGES <= MAX_STAGES)
    else $error("hem_lane: %0d stages configured, 1..%0d supported", STAGES, MAX_STAGES);

    assert (MERGE_CYCLE >= OFF_OVF + OVF_CYCLES)
    else $error("hem_lane: overflow result arrives after the merge");
  end

  logic [LATENCY-1:0] accept_history;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_history <= '0;
    end else begin
      accept_history <= {accept_history[LATENCY-2:0], req_valid_i && req_ready_o};
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid_o == accept_history[LATENCY-1])
  else $error("hem_lane: response valid differs from the accept %0d cycles before", LATENCY);

  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid_o |-> !$isunknown(rsp_o))
  else $error("hem_lane: unknown response fields");

  assert property (@(posedge clk) disable iff (!rst_n) slot_i == '0 |-> !req_ready_o)
  else $error("hem_lane: ready in the reserved slot");
`endif

endmodule
