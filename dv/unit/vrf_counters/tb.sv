// Unit testbench of the per-VRF lookup counters against a count model.
// The model arrays have one place per configured VRF and are indexed with
// the full VRF field, whose upper bits are always zero here.
/* verilator lint_off WIDTHTRUNC */
module tb
  import hem_pkg::*;
;

`ifdef TB_CFG_REDUCED
  localparam hem_cfg_t CFG = HEM_CFG_REDUCED;
`else
  localparam hem_cfg_t CFG = HEM_CFG_PROOF;
`endif
  localparam int unsigned SLOT_W = $clog2(CFG.frame_len);
  localparam int unsigned CTR_W = CFG.counter_w;
  localparam int unsigned BUBBLE_SLOT = lookup_latency(CFG) % CFG.frame_len;
  localparam int unsigned HOST_LATENCY = 3;
  localparam int unsigned CYCLES = 60000;
  localparam int unsigned WATCHDOG = 200000;

  typedef logic [CTR_W-1:0] count_t;

  logic                         clk;
  logic                         rst_n;
  logic            [SLOT_W-1:0] slot;
  logic                         event_valid;
  hem_rsp_status_e              event_status;
  logic            [ VRF_W-1:0] event_vrf;
  logic                         host_valid;
  logic            [ VRF_W-1:0] host_vrf;
  logic                         host_clear;
  logic                         host_done;
  count_t                       hit;
  count_t                       miss;
  count_t                       error;

  hem_vrf_counters #(
      .CFG(CFG)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .slot_i        (slot),
      .event_valid_i (event_valid),
      .event_status_i(event_status),
      .event_vrf_i   (event_vrf),
      .host_valid_i  (host_valid),
      .host_vrf_i    (host_vrf),
      .host_clear_i  (host_clear),
      .host_done_o   (host_done),
      .hit_o         (hit),
      .miss_o        (miss),
      .error_o       (error)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  int unsigned passed;
  int unsigned failed;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed < 20) $display("FAIL %0t: %s", $time, what);
    end
  endfunction

  // COUNT MODEL
  // Counts wrap at the counter width. A snapshot holds the counts of every
  // response before the bubble cycle in which the request is served.
  count_t model_hit  [CFG.vrfs];
  count_t model_miss [CFG.vrfs];
  count_t model_error[CFG.vrfs];

  typedef struct {
    int unsigned due;
    count_t      hit;
    count_t      miss;
    count_t      error;
  } answer_t;

  answer_t     expected[$];
  int unsigned cycle;
  int unsigned zeroed_at;  // first cycle a request can be served
  bit          request_open;  // request raised and not served yet
  int unsigned snapshots;
  int unsigned clears;
  int unsigned events;
  int unsigned wraps;

  function automatic void model_event(logic [VRF_W-1:0] vrf, hem_rsp_status_e status);
    if (32'(vrf) >= CFG.vrfs) return;
    events++;
    case (status)
      RSP_HIT, RSP_DEFAULT: begin
        if (model_hit[vrf] == '1) wraps++;
        model_hit[vrf]++;
      end
      RSP_MISS: model_miss[vrf]++;
      default: model_error[vrf]++;
    endcase
  endfunction

  // The slot counter runs from the release of reset, like the frame counter.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot <= '0;
    end else begin
      slot <= (32'(slot) == CFG.frame_len - 1) ? '0 : slot + 1'b1;
    end
  end

  // Model side of the clock edge: events of this cycle, and the service of a
  // waiting request in a bubble cycle.
  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;
      if (event_valid) model_event(event_vrf, event_status);
      if (request_open && 32'(slot) == BUBBLE_SLOT && cycle >= zeroed_at) begin
        answer_t answer;
        answer.due = cycle + HOST_LATENCY;
        if (32'(host_vrf) < CFG.vrfs) begin
          answer.hit   = model_hit[host_vrf];
          answer.miss  = model_miss[host_vrf];
          answer.error = model_error[host_vrf];
          if (host_clear) begin
            model_hit[host_vrf]   = '0;
            model_miss[host_vrf]  = '0;
            model_error[host_vrf] = '0;
          end
        end else begin
          answer.hit   = '0;
          answer.miss  = '0;
          answer.error = '0;
        end
        expected.push_back(answer);
        request_open = 1'b0;
      end
      if (host_done) begin
        if (expected.size() == 0) begin
          check(1'b0, "answer without a request");
        end else begin
          answer_t answer;
          answer = expected.pop_front();
          check(answer.due == cycle, $sformatf("answer in cycle %0d, expected %0d", cycle,
                                               answer.due));
          check(hit == answer.hit && miss == answer.miss && error == answer.error, $sformatf(
                "VRF %0d counts %0d/%0d/%0d, expected %0d/%0d/%0d", host_vrf, hit, miss, error,
                answer.hit, answer.miss, answer.error));
        end
      end
    end
  end

  // STIMULUS
  // A few VRFs take most lookups, so back-to-back and one-apart updates of one
  // VRF are frequent. Some lookups name a VRF beyond the configured number.
  int unsigned hot_vrfs;
  int unsigned load_percent;

  function automatic logic [VRF_W-1:0] pick_vrf();
    int unsigned draw;
    draw = $urandom_range(0, 99);
    if (draw < 3) return VRF_W'(CFG.vrfs + $urandom_range(0, 3));
    if (draw < 85) return VRF_W'($urandom_range(0, hot_vrfs - 1));
    return VRF_W'($urandom_range(0, CFG.vrfs - 1));
  endfunction

  task automatic drive_cycle();
    @(negedge clk);
    event_valid = 1'b0;
    if (32'(slot) != BUBBLE_SLOT && $urandom_range(0, 99) < load_percent) begin
      event_valid  = 1'b1;
      event_vrf    = pick_vrf();
      event_status = hem_rsp_status_e'($urandom_range(0, 3));
    end
  endtask

  // Requests are held until their answer and dropped in the next cycle.
  task automatic host_request(logic [VRF_W-1:0] vrf, bit clear);
    host_valid   = 1'b1;
    host_vrf     = vrf;
    host_clear   = clear;
    request_open = 1'b1;
    do drive_cycle(); while (!host_done);
    drive_cycle();
    host_valid = 1'b0;
    if (clear) clears++;
    else snapshots++;
  endtask

  task automatic run(int unsigned cycles, int unsigned hot, int unsigned load);
    hot_vrfs     = hot;
    load_percent = load;
    for (int unsigned n = 0; n < cycles; n++) begin
      if ($urandom_range(0, 19) == 0) begin
        host_request(($urandom_range(0, 9) == 0) ? VRF_W'(CFG.vrfs) : pick_vrf(),
                     $urandom_range(0, 3) == 0);
      end else begin
        drive_cycle();
      end
    end
  endtask

  task automatic reset_all();
    rst_n = 1'b0;
    event_valid = 1'b0;
    host_valid = 1'b0;
    request_open = 1'b0;
    expected.delete();
    foreach (model_hit[v]) begin
      model_hit[v]   = '0;
      model_miss[v]  = '0;
      model_error[v] = '0;
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    cycle = 0;
    zeroed_at = CFG.vrfs;
  endtask

  // A request raised at once after reset waits for the zeroing and reads 0.
  task automatic test_after_reset();
    reset_all();
    host_request('0, 1'b0);
    repeat (CFG.vrfs) drive_cycle();
  endtask

  initial begin
    passed = 0;
    failed = 0;
    snapshots = 0;
    clears = 0;
    events = 0;
    wraps = 0;
    rst_n = 1'b1;
    event_valid = 1'b0;
    event_vrf = '0;
    event_status = RSP_MISS;
    host_valid = 1'b0;
    host_vrf = '0;
    host_clear = 1'b0;
    #1 rst_n = 1'b0;

    test_after_reset();
    run(CYCLES / 3, 1, 100);
    run(CYCLES / 3, 2, 100);
    run(CYCLES / 3, CFG.vrfs, 60);

    // Reset in mid-traffic: counts return to zero. Lookups resume once the
    // words are zeroed, as they do after init.
    reset_all();
    hot_vrfs = 2;
    load_percent = 0;
    repeat (CFG.vrfs) drive_cycle();
    run(2000, 2, 100);
    repeat (HOST_LATENCY + 2) drive_cycle();

    check(expected.size() == 0, "answers outstanding at the end");
    check(snapshots > 100 && clears > 20, $sformatf("%0d snapshots, %0d clears", snapshots,
                                                    clears));
`ifndef TB_CFG_REDUCED
    check(wraps > 0, "a count wrapped");
`endif
    $display("vrf_counters: %0d events, %0d snapshots, %0d clears, %0d wraps", events, snapshots,
             clears, wraps);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "vrf_counters: %0d checks failed", failed);
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("FAIL: watchdog after %0d cycles", WATCHDOG);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "vrf_counters: watchdog");
  end

endmodule
