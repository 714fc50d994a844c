// Unit testbench of the error log and counts.
module tb;
  import hem_pkg::*;

  localparam int unsigned CYCLES = 20000;
  localparam int unsigned DELAY = 2;  // events reach the counts and the log after two edges

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  localparam int unsigned UPDATE_EVENTS = 4;

  hem_ecc_event_t [              1:0][ECC_EVENTS-1:0] events = '0;
  hem_ecc_event_t [UPDATE_EVENTS-1:0]                 update_events = '0;
  logic                                               log_clear = 1'b0;
  logic                                               corrected_clear = 1'b0;
  logic                                               uncorrectable_clear = 1'b0;
  hem_ecc_log_t                                       log;
  logic           [  ECC_COUNT_W-1:0]                 corrected;
  logic           [  ECC_COUNT_W-1:0]                 uncorrectable;
  logic                                               uncorrectable_event;

  always #5 clk = ~clk;

  hem_ecc_log u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .event_i              (events),
      .update_event_i       (update_events),
      .log_clear_i          (log_clear),
      .corrected_clear_i    (corrected_clear),
      .uncorrectable_clear_i(uncorrectable_clear),
      .log_o                (log),
      .corrected_o          (corrected),
      .uncorrectable_o      (uncorrectable),
      .uncorrectable_event_o(uncorrectable_event)
  );

  // CHECK COUNTS
  int unsigned passed = 0;
  int unsigned failed = 0;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed < 20) $display("FAIL %0t: %s", $time, what);
    end
  endfunction

  // MODEL
  // Events of one cycle, as the log must see them DELAY edges later.
  typedef struct {
    int unsigned  corrected;
    int unsigned  uncorrectable;
    bit           any;
    bit           from_update;
    hem_ecc_log_t first;
  } batch_t;

  batch_t       pending                                         [$];
  longint       model_corrected;
  longint       model_uncorrectable;
  hem_ecc_log_t model_log;
  bit           model_event;
  int unsigned  logs_taken;
  int unsigned  overflows;
  int unsigned  clear_races;
  int unsigned  update_logs;  // logged errors found by commands

  function automatic batch_t summarize();
    batch_t batch;
    batch = '{corrected: 0, uncorrectable: 0, any: 0, from_update: 0, first: '0};
    for (int lane = 0; lane < 2; lane++) begin
      for (int e = 0; e < ECC_EVENTS; e++) begin
        if (!events[lane][e].valid) continue;
        if (events[lane][e].ecc == ECC_CORRECTED) batch.corrected++;
        if (events[lane][e].ecc == ECC_UNCORRECTABLE) begin
          batch.uncorrectable++;
          if (!batch.any) begin
            batch.any = 1;
            batch.first = '{
                valid: 1'b1,
                overflow: 1'b0,
                replica: 1'(lane),
                source: events[lane][e].source,
                word: events[lane][e].word,
                granule: events[lane][e].granule,
                syndrome: events[lane][e].syndrome
            };
          end
        end
      end
    end
    // Errors found by commands come after every lookup's, copy 0 first.
    for (int u = 0; u < UPDATE_EVENTS; u++) begin
      if (!update_events[u].valid) continue;
      if (update_events[u].ecc == ECC_CORRECTED) batch.corrected++;
      if (update_events[u].ecc == ECC_UNCORRECTABLE) begin
        batch.uncorrectable++;
        if (!batch.any) begin
          batch.any = 1;
          batch.from_update = 1;
          batch.first = '{
              valid: 1'b1,
              overflow: 1'b0,
              replica: 1'(u % 2),
              source: update_events[u].source,
              word: update_events[u].word,
              granule: update_events[u].granule,
              syndrome: update_events[u].syndrome
          };
        end
      end
    end
    return batch;
  endfunction

  function automatic hem_ecc_event_t random_event(int unsigned busy_pct);
    hem_ecc_event_t ev;
    ev = hem_ecc_event_t'({$urandom, $urandom});
    ev.valid = $urandom_range(0, 99) < busy_pct;
    ev.ecc = $urandom_range(0, 1) == 0 ? ECC_CORRECTED : ECC_UNCORRECTABLE;
    return ev;
  endfunction

  // STIMULUS
  initial begin
    batch_t batch;
    int unsigned busy_pct;

    model_corrected = 0;
    model_uncorrectable = 0;
    model_log = '0;
    model_event = 0;
    logs_taken = 0;
    overflows = 0;
    clear_races = 0;
    update_logs = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int unsigned d = 0; d + 1 < DELAY; d++) pending.push_back('{0, 0, 0, 0, '0});

    for (int unsigned n = 0; n < CYCLES; n++) begin
      @(negedge clk);
      // Quiet stretches let the log be cleared and filled again.
      busy_pct = (n / 500) % 2 == 0 ? 3 : 0;
      for (int lane = 0; lane < 2; lane++) begin
        for (int e = 0; e < ECC_EVENTS; e++) events[lane][e] = random_event(busy_pct);
      end
      for (int u = 0; u < UPDATE_EVENTS; u++) update_events[u] = random_event(busy_pct);
      log_clear = $urandom_range(0, 99) == 0;
      corrected_clear = $urandom_range(0, 199) == 0;
      uncorrectable_clear = $urandom_range(0, 199) == 0;
      pending.push_back(summarize());

      // Outputs after this edge: counts and log take the batch due now.
      batch = pending.pop_front();
      if (corrected_clear) model_corrected = 0;
      if (uncorrectable_clear) model_uncorrectable = 0;
      model_corrected += longint'(batch.corrected);
      model_uncorrectable += longint'(batch.uncorrectable);
      model_event = batch.any;
      if (batch.any && model_log.valid && log_clear) clear_races++;
      if (batch.any && model_log.valid && !log_clear && !model_log.overflow) overflows++;
      if (batch.any && (!model_log.valid || log_clear)) begin
        logs_taken++;
        if (batch.from_update) update_logs++;
        model_log = batch.first;
      end else if (log_clear) begin
        model_log = '0;
      end else if (batch.any) begin
        model_log.overflow = 1'b1;
      end

      @(posedge clk);
      #1;
      check(corrected == ECC_COUNT_W'(model_corrected), $sformatf(
            "corrected %0d, model %0d", corrected, model_corrected));
      check(uncorrectable == ECC_COUNT_W'(model_uncorrectable), $sformatf(
            "uncorrectable %0d, model %0d", uncorrectable, model_uncorrectable));
      check(log === model_log, $sformatf("log %p, model %p", log, model_log));
      check(uncorrectable_event === model_event, "uncorrectable event pulse");
    end

    @(negedge clk);
    events = '0;
    update_events = '0;
    log_clear = 1'b0;
    corrected_clear = 1'b0;
    uncorrectable_clear = 1'b0;

    // Reset in mid-traffic clears everything.
    rst_n = 1'b0;
    #1;
    check(corrected == '0 && uncorrectable == '0 && log == '0 && !uncorrectable_event,
          "state left after reset");
    @(negedge clk);
    rst_n = 1'b1;

    check(logs_taken > 20 && overflows > 20 && clear_races > 0 && update_logs > 0, $sformatf(
          "%0d logged (%0d from commands), %0d overflows, %0d clears meeting an error",
          logs_taken,
          update_logs,
          overflows,
          clear_races
          ));
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "ecc_log: %0d checks failed", failed);
    $finish;
  end

endmodule
