// Error log and counts of the ECC events of both lanes and of the update side.
module hem_ecc_log
  import hem_pkg::*;
#(
    parameter type event_t = hem_ecc_event_t,
    parameter type log_t = hem_ecc_log_t,
    parameter int unsigned UPDATE_EVENTS = 4  // copy 0 and copy 1 of each update unit
) (
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  event_t [              1:0][ECC_EVENTS-1:0] event_i,
    input  event_t [UPDATE_EVENTS-1:0]                 update_event_i,
    input  logic                                       log_clear_i,
    input  logic                                       corrected_clear_i,
    input  logic                                       uncorrectable_clear_i,
    output log_t                                       log_o,
    output logic   [  ECC_COUNT_W-1:0]                 corrected_o,
    output logic   [  ECC_COUNT_W-1:0]                 uncorrectable_o,
    output logic                                       uncorrectable_event_o
);

  localparam int unsigned LANE_SOURCES = 2 * ECC_EVENTS;
  localparam int unsigned SOURCES = LANE_SOURCES + UPDATE_EVENTS;
  localparam int unsigned SUM_W = $clog2(SOURCES + 1);

  // FLATTEN
  // Update events follow the lanes' events. Even ones are copy 0.
  event_t [SOURCES-1:0] events;
  logic   [SOURCES-1:0] replica;
  logic   [SOURCES-1:0] corrected;
  logic   [SOURCES-1:0] uncorrectable;

  always_comb begin
    for (int unsigned lane = 0; lane < 2; lane++) begin
      for (int unsigned e = 0; e < ECC_EVENTS; e++) begin
        events[lane*ECC_EVENTS+e]  = event_i[lane][e];
        replica[lane*ECC_EVENTS+e] = lane != 0;
      end
    end
    for (int unsigned u = 0; u < UPDATE_EVENTS; u++) begin
      events[LANE_SOURCES+u]  = update_event_i[u];
      replica[LANE_SOURCES+u] = u % 2 != 0;
    end
    for (int unsigned i = 0; i < SOURCES; i++) begin
      corrected[i]     = events[i].valid && events[i].ecc == ECC_CORRECTED;
      uncorrectable[i] = events[i].valid && events[i].ecc == ECC_UNCORRECTABLE;
    end
  end

  // FIRST UNCORRECTABLE
  // Lane 0 before lane 1, within a lane the lowest event index, and the
  // update side last.
  log_t first;

  always_comb begin
    first = '0;
    for (int i = int'(SOURCES) - 1; i >= 0; i--) begin
      if (uncorrectable[i]) begin
        first = '{
            valid: 1'b1,
            overflow: 1'b0,
            replica: replica[i],
            source: events[i].source,
            word: events[i].word,
            granule: events[i].granule,
            syndrome: events[i].syndrome
        };
      end
    end
  end

  // SUMS
  logic [SUM_W-1:0] corrected_sum;
  logic [SUM_W-1:0] uncorrectable_sum;

  always_comb begin
    corrected_sum     = '0;
    uncorrectable_sum = '0;
    for (int unsigned i = 0; i < SOURCES; i++) begin
      corrected_sum     = corrected_sum + SUM_W'(corrected[i]);
      uncorrectable_sum = uncorrectable_sum + SUM_W'(uncorrectable[i]);
    end
  end

  log_t             first_q;
  logic [SUM_W-1:0] corrected_sum_q;
  logic [SUM_W-1:0] uncorrectable_sum_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_q             <= '0;
      corrected_sum_q     <= '0;
      uncorrectable_sum_q <= '0;
    end else begin
      first_q             <= first;
      corrected_sum_q     <= corrected_sum;
      uncorrectable_sum_q <= uncorrectable_sum;
    end
  end

  // COUNTS
  // Counts saturate. A clear in the same cycle as an event keeps the event.
  function automatic logic [ECC_COUNT_W-1:0] saturate_add(logic [ECC_COUNT_W-1:0] count,
                                                          logic [SUM_W-1:0] sum);
    logic [ECC_COUNT_W:0] total;
    total = {1'b0, count} + (ECC_COUNT_W + 1)'(sum);
    return total[ECC_COUNT_W] ? '1 : total[ECC_COUNT_W-1:0];
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corrected_o     <= '0;
      uncorrectable_o <= '0;
    end else begin
      corrected_o <= saturate_add(corrected_clear_i ? '0 : corrected_o, corrected_sum_q);
      uncorrectable_o <= saturate_add(
          uncorrectable_clear_i ? '0 : uncorrectable_o, uncorrectable_sum_q
      );
    end
  end

  // LOG
  // The first uncorrectable error is held until software clears it. Later
  // ones only set overflow. A clear in the same cycle as an error logs it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_o                 <= '0;
      uncorrectable_event_o <= 1'b0;
    end else begin
      uncorrectable_event_o <= first_q.valid;
      if (first_q.valid && (!log_o.valid || log_clear_i)) begin
        log_o <= first_q;
      end else if (log_clear_i) begin
        log_o <= '0;
      end else if (first_q.valid) begin
        log_o.overflow <= 1'b1;
      end
    end
  end

  // ASSERTIONS
  // The reset in disable iff looks like a synchronous use of rst_n to lint.
  // verilator lint_off SYNCASYNCNET
`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) first_q.valid == (uncorrectable_sum_q != '0))
  else $error("hem_ecc_log: logged error and count disagree");

  assert property (@(posedge clk) disable iff (!rst_n) log_o.overflow |-> log_o.valid)
  else $error("hem_ecc_log: overflow without a logged error");

  for (genvar i = 0; i < SOURCES; i++) begin : g_event
    assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(events[i].valid))
    else $error("hem_ecc_log: unknown event valid %0d", i);
  end
`endif
  // verilator lint_on SYNCASYNCNET

endmodule
