// Simulation of the end-to-end harness with random lookups on both lanes and two random routes.
module tb
  import hem_pkg::*;
;

  localparam hem_cfg_t CFG = HEM_CFG_PROOF;
  localparam int unsigned KEY_BITS = CFG.key_w4;
  localparam int unsigned VRF_BITS = $clog2(CFG.vrfs);
  localparam int unsigned COMMANDS = 2;
  localparam int unsigned CYCLES = 200;
  localparam int unsigned RUNS = 40;

  logic                                    clk;
  logic                                    rst_n;
  logic                                    run_rst_n;
  logic [     1:0]                         lookup_valid;
  logic [     1:0]                         lookup_family;
  logic [     1:0][VRF_BITS-1:0]           lookup_vrf;
  logic [     1:0][KEY_BITS-1:0]           lookup_key;
  logic [COMMANDS-1:0]                     route_family;
  logic [COMMANDS-1:0][VRF_BITS-1:0]       route_vrf;
  logic [COMMANDS-1:0][   LEN_W-1:0]       route_len;
  logic [COMMANDS-1:0][KEY_BITS-1:0]       route_prefix;
  logic [COMMANDS-1:0][    NH_W-1:0]       route_next_hop;

  tb_formal_e2e #(
      .CFG(CFG)
  ) u_harness (
      .clk             (clk),
      .rst_n           (rst_n),
      .lookup_valid_i  (lookup_valid),
      .lookup_family_i (lookup_family),
      .lookup_vrf_i    (lookup_vrf),
      .lookup_key_i    (lookup_key),
      .route_family_i  (route_family),
      .route_vrf_i     (route_vrf),
      .route_len_i     (route_len),
      .route_prefix_i  (route_prefix),
      .route_next_hop_i(route_next_hop)
  );

  // The harness holds reset for its first cycle. Later runs reset it again
  // for one cycle.
  assign rst_n = u_harness.out_of_reset_q && run_rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // STIMULUS
  int passed;
  int failed;
  int unsigned hits[2];
  int unsigned removed;
  int unsigned done_cycle;
  int unsigned latest;

  task automatic pick_routes();
    for (int unsigned c = 0; c < COMMANDS; c++) begin
      route_family[c] = 1'($urandom_range(0, 1));
      route_vrf[c] = VRF_BITS'($urandom_range(0, CFG.vrfs - 1));
      route_len[c] = LEN_W'($urandom_range(0, KEY_BITS));
      route_prefix[c] = KEY_BITS'($urandom);
      route_next_hop[c] = NH_W'($urandom);
    end
    // Half of the deletes name the inserted route.
    if ($urandom_range(0, 1) == 0) begin
      route_family[1] = route_family[0];
      route_vrf[1] = route_vrf[0];
      route_len[1] = route_len[0];
      route_prefix[1] = route_prefix[0];
    end
  endtask

  // Half of the lookups fall inside a route, in its VRF and family.
  task automatic pick_lookups();
    for (int unsigned lane = 0; lane < 2; lane++) begin
      int unsigned r;
      logic [KEY_BITS-1:0] mask;
      lookup_valid[lane] = $urandom_range(0, 3) != 0;
      lookup_family[lane] = 1'($urandom_range(0, 1));
      lookup_vrf[lane] = VRF_BITS'($urandom_range(0, CFG.vrfs - 1));
      lookup_key[lane] = KEY_BITS'($urandom);
      if ($urandom_range(0, 1) == 0) begin
        r = $urandom_range(0, COMMANDS - 1);
        mask = ~({KEY_BITS{1'b1}} >> route_len[r]);
        lookup_family[lane] = route_family[r];
        lookup_vrf[lane] = route_vrf[r];
        lookup_key[lane] = (route_prefix[r] & mask) | (lookup_key[lane] & ~mask);
      end
    end
  endtask

  initial begin
    passed = 0;
    failed = 0;
    hits = '{0, 0};
    removed = 0;
    latest = 0;
    run_rst_n = 1'b1;
    lookup_valid = '0;
    lookup_family = '0;
    lookup_vrf = '0;
    lookup_key = '0;
    pick_routes();
    for (int unsigned run = 0; run < RUNS; run++) begin
      done_cycle = 0;
      for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
        @(negedge clk);
        run_rst_n = 1'b1;
        pick_lookups();
        if (u_harness.done_q == 2'(COMMANDS) && done_cycle == 0) done_cycle = cycle;
      end
      if (u_harness.done_q == 2'(COMMANDS)) begin
        passed++;
        if (done_cycle > latest) latest = done_cycle;
      end else begin
        failed++;
        $error("run %0d: %0d of %0d commands completed", run, u_harness.done_q, COMMANDS);
      end
      if (u_harness.tables[COMMANDS] == '0) removed++;
      @(negedge clk);
      run_rst_n = 1'b0;
      lookup_valid = '0;
      pick_routes();
    end

    // Both lanes saw routes, and some deletes removed theirs.
    if (hits[0] == 0 || hits[1] == 0 || removed == 0) begin
      failed++;
      $error("%0d and %0d hits on the lanes, %0d routes removed", hits[0], hits[1], removed);
    end
    $display("%0d runs, %0d and %0d hits, %0d routes removed, last completion in cycle %0d", RUNS,
             hits[0], hits[1], removed, latest);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "e2e: %0d checks failed", failed);
    $finish;
  end

  // Every answer counted as one check of the harness assertions.
  always @(posedge clk) begin
    if (rst_n && u_harness.cpl_valid
        && u_harness.cpl.status != u_harness.expected_status[u_harness.current]) begin
      failed <= failed + 1;
      $error("command %0d completed with status %0d", u_harness.current, u_harness.cpl.status);
    end
  end

  for (genvar lane = 0; lane < 2; lane++) begin : g_monitor
    always @(posedge clk) begin
      if (rst_n) begin
        if (!u_harness.answer_ok[lane]) begin
          failed <= failed + 1;
          $error("lane %0d: answer %p to key %0h is neither table's", lane, u_harness.rsp[lane],
                 u_harness.g_check[lane].oldest.key);
        end else if (u_harness.rsp_valid[lane]) begin
          passed <= passed + 1;
          if (u_harness.rsp[lane].status == RSP_HIT) hits[lane] <= hits[lane] + 1;
        end
      end
    end
  end

endmodule
