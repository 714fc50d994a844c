// Simulation of the end-to-end harness with random keys and one random route.
module tb
  import hem_pkg::*;
;

  localparam hem_cfg_t CFG = HEM_CFG_PROOF;
  localparam int unsigned KEY4_W = CFG.key_w4;
  localparam int unsigned CYCLES = 1000;

  logic              clk;
  logic              rst_n;
  logic [KEY4_W-1:0] lookup_key;
  logic [KEY4_W-1:0] route_prefix;
  logic [ LEN_W-1:0] route_len;
  logic [  NH_W-1:0] route_next_hop;

  tb_formal_e2e #(
      .CFG(CFG)
  ) u_harness (
      .clk             (clk),
      .rst_n           (rst_n),
      .lookup_key_i    (lookup_key),
      .route_prefix_i  (route_prefix),
      .route_len_i     (route_len),
      .route_next_hop_i(route_next_hop)
  );

  // The harness holds reset for its first cycle.
  assign rst_n = u_harness.started_q;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // STIMULUS
  int passed;
  int failed;
  int unsigned cycle;
  int unsigned done_cycle[2];
  int unsigned hits;

  initial begin
    logic [KEY4_W-1:0] mask;
    passed = 0;
    failed = 0;
    hits = 0;
    done_cycle = '{0, 0};
    route_len = LEN_W'($urandom_range(1, KEY4_W));
    mask = ~(KEY4_W'({KEY4_W{1'b1}}) >> route_len);
    route_prefix = KEY4_W'($urandom) & mask;
    route_next_hop = NH_W'($urandom_range(1, 1000));
    lookup_key = '0;
    for (cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      // Half of the keys fall inside the route.
      lookup_key = KEY4_W'($urandom);
      if ($urandom_range(0, 1) == 0) lookup_key = route_prefix | (lookup_key & ~mask);
      if (u_harness.epoch_q == 2'd1 && done_cycle[0] == 0) done_cycle[0] = cycle;
      if (u_harness.epoch_q == 2'd2 && done_cycle[1] == 0) done_cycle[1] = cycle;
    end

    // Both commands complete with success, and the route was seen.
    if (done_cycle[0] != 0 && done_cycle[1] != 0 && u_harness.status_q[0] == ST_SUCCESS
        && u_harness.status_q[1] == ST_SUCCESS && hits != 0) begin
      passed++;
    end else begin
      failed++;
      $error("insert done at %0d, delete done at %0d, %0d hits", done_cycle[0], done_cycle[1],
             hits);
    end
    $display("route %0h/%0d: insert done in cycle %0d, delete in cycle %0d, %0d hits", route_prefix,
             route_len, done_cycle[0], done_cycle[1], hits);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "e2e: %0d checks failed", failed);
    $finish;
  end

  // Every answer counted as one check of the harness assertion.
  always @(posedge clk) begin
    if (rst_n && u_harness.rsp_valid[0]) begin
      if (u_harness.answer_ok) begin
        passed <= passed + 1;
      end else begin
        failed <= failed + 1;
        $error("answer %p to key %0h is neither table's", u_harness.rsp[0], u_harness.oldest.key);
      end
      if (u_harness.rsp[0].status == RSP_HIT) hits <= hits + 1;
    end
  end

endmodule
