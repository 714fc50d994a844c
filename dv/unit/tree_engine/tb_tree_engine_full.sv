// Full-size build of the tree update engine, held idle after reset.
// Only the valid bits of the outputs are checked here.
/* verilator lint_off UNUSEDSIGNAL */
// verilog_format: off
`pragma diagnostic ignore="-Wunused-but-set-variable"
// verilog_format: on
module tb_tree_engine_full;
  import hem_pkg::*;

  localparam hem_cfg_t CFG = HEM_CFG_FULL;
  localparam int unsigned SLOT_W = $clog2(CFG.frame_len);
  localparam int unsigned IDLE_CYCLES = 200;

  logic                                                clk;
  logic                                                rst_n;
  logic             [ SLOT_W-1:0]                      slot;
  logic                                                grant_ready;
  logic                                                step_valid;
  hem_step_t                                           step;
  logic                                                cpl_valid;
  hem_cpl_req_t                                        cpl;
  hem_map_req_t                                        part_query;
  hem_route_delta_t                                    route_delta;
  hem_vrf_use_t                                        engine_vrf;
  logic                                                adm_valid;
  hem_adm_req_t                                        adm;
  logic                                                adm_release;
  logic                                                pop_valid;
  logic             [CLASS_W-1:0]                      pop_class;
  logic                                                free_valid;
  hem_free_t                                           free;
  logic                                                wave_valid;
  hem_wave_t                                           wave;
  hem_tap_node_t    [        1:0][1:0][MAX_STAGES-1:0] tap_node;
  logic                                                walk_valid;
  hem_walk_req_t                                       walk_req;
  hem_vrf_use_t                                        fault;
  hem_ecc_event_t   [        1:0]                      ecc_event;
  int unsigned                                         passed;
  int unsigned                                         failed;

  hem_tree_engine #(
      .CFG(CFG)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .slot_i         (slot),
      .grant_valid_i  (1'b0),
      .grant_ready_o  (grant_ready),
      .grant_i        ('0),
      .step_valid_o   (step_valid),
      .step_o         (step),
      .cpl_valid_o    (cpl_valid),
      .cpl_ready_i    (1'b1),
      .cpl_o          (cpl),
      .part_query_o   (part_query),
      .part_answer_i  ('0),
      .route_delta_o  (route_delta),
      .engine_vrf_o   (engine_vrf),
      .adm_valid_o    (adm_valid),
      .adm_o          (adm),
      .adm_done_i     (1'b0),
      .adm_rsp_i      ('0),
      .adm_release_o  (adm_release),
      .pop_valid_o    (pop_valid),
      .pop_class_o    (pop_class),
      .pop_done_i     (1'b0),
      .pop_ptr_i      ('0),
      .free_valid_o   (free_valid),
      .free_ready_i   (1'b1),
      .free_o         (free),
      .wave_valid_o   (wave_valid),
      .wave_soon_o    (),
      .wave_ready_i   (1'b0),
      .wave_id_i      ('0),
      .wave_o         (wave),
      .wave_done_i    (1'b0),
      .wave_done_id_i ('0),
      .tap_root_i     ('0),
      .tap_default_i  ('0),
      .tap_node_i     (tap_node),
      .probe_rsp_i    ('0),
      .ovf_probe_rsp_i('0),
      .walk_valid_o   (walk_valid),
      .walk_ready_i   (1'b0),
      .walk_o         (walk_req),
      .walk_done_i    (1'b0),
      .walk_rsp_i     ('0),
      .fault_o        (fault),
      .ecc_event_o    (ecc_event)
  );

  // The tap array is too wide for one fill literal.
  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      for (int family = 0; family < 2; family++) begin
        for (int stage = 0; stage < MAX_STAGES; stage++) tap_node[lane][family][stage] = '0;
      end
    end
  end

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) slot <= '0;
    else slot <= slot == SLOT_W'(CFG.frame_len - 1) ? '0 : slot + 1'b1;
  end

  // An engine with no grant stays quiet.
  initial begin
    passed = 0;
    failed = 0;
    rst_n  = 1'b1;
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    repeat (IDLE_CYCLES) begin
      @(posedge clk);
      if (step_valid !== 1'b0 || cpl_valid !== 1'b0 || wave_valid !== 1'b0 || adm_valid !== 1'b0 ||
          pop_valid !== 1'b0 || free_valid !== 1'b0 || route_delta.valid !== 1'b0 ||
          part_query.valid !== 1'b0 || walk_valid !== 1'b0 || fault.valid !== 1'b0 ||
          ecc_event[0].valid !== 1'b0 || ecc_event[1].valid !== 1'b0) begin
        failed++;
        $display("ERROR: output active without a grant at %0t", $time);
      end else begin
        passed++;
      end
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "full-size engine not idle");
    $finish;
  end

endmodule
