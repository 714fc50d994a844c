// Admission of node allocator requests and account register writes.
module hem_alloc_admit
  import hem_pkg::*;
  import hem_alloc_pkg::*;
#(
    parameter hem_cfg_t CFG = HEM_CFG_FULL,
    parameter int unsigned COUNT_BITS = ALLOC_WORD_W,  // word count width
    localparam int unsigned C = NUM_CLASSES,
    localparam int unsigned SUM_W = COUNT_BITS + 1,
    localparam int unsigned RESERVE_W = ALLOC_RESERVE_W,
    localparam int unsigned ACCT_W = ALLOC_WORD_W
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    // requests
    input  logic                                          adm_valid_i,
    input  hem_adm_req_t                                  adm_i,
    output logic                                          adm_done_o,
    output hem_adm_rsp_t                                  adm_rsp_o,
    input  logic                                          adm_release_i,
    input  logic                                          pop_valid_i,
    input  logic         [   CLASS_W-1:0]                 pop_class_i,
    input  logic         [    PART_W-1:0]                 acct_partition_i,
    input  logic         [   CLASS_W-1:0]                 acct_class_i,
    input  logic                                          acct_write_valid_i,
    input  logic                                          acct_write_cap_i,
    input  logic         [    ACCT_W-1:0]                 acct_write_value_i,
    output logic                                          acct_write_done_o,
    output logic                                          acct_write_refused_o,
    // class state
    input  logic         [         C-1:0][COUNT_BITS-1:0] free_count_i,
    input  logic         [         C-1:0][ RESERVE_W-1:0] borrowed_i,
    input  logic         [         C-1:0][COUNT_BITS-1:0] deferred_i,
    input  logic                                          push_i,
    output logic                                          handover_open_o,
    // partition accounts
    output logic         [    PART_W-1:0]                 row_partition_o,
    input  logic                                          settled_i,
    input  logic         [         C-1:0][COUNT_BITS-1:0] row_used_i,
    input  logic         [         C-1:0][COUNT_BITS-1:0] row_reservation_i,
    input  logic         [         C-1:0][COUNT_BITS-1:0] row_cap_i,
    input  logic         [         C-1:0][     SUM_W-1:0] unused_total_i,
    input  logic         [         C-1:0][     SUM_W-1:0] used_total_i,
    // outcome
    output logic                                          commit_o,
    output logic         [    PART_W-1:0]                 charge_partition_o,
    output logic         [         C-1:0][           2:0] charge_count_o,
    output logic         [         C-1:0][ RESERVE_W-1:0] take_reserve_o,
    output logic         [         C-1:0][COUNT_BITS-1:0] promised_o,
    output logic         [    PART_W-1:0]                 window_partition_o,
    output logic                                          set_account_o,
    output logic                                          set_cap_o,
    output logic         [    PART_W-1:0]                 set_partition_o,
    output logic         [   CLASS_W-1:0]                 set_class_o,
    output logic         [COUNT_BITS-1:0]                 set_value_o
);

  localparam int unsigned P = CFG.partitions;
  localparam int unsigned MARGIN_W = COUNT_BITS + 3;  // signed room arithmetic
  localparam int unsigned RETRY_CYCLES = 4;  // most frees let in between two tries of a waiting admission

  typedef logic [COUNT_BITS-1:0] count_t;
  typedef logic signed [MARGIN_W-1:0] margin_t;
  typedef logic [RESERVE_W-1:0] reserve_t;

  typedef enum logic [3:0] {
    ADMIT_IDLE    = 4'd0,
    ADMIT_LOAD    = 4'd1,
    ADMIT_PREPARE = 4'd2,
    ADMIT_JUDGE   = 4'd3,
    ADMIT_DECIDE  = 4'd4,
    ADMIT_WAIT    = 4'd5,
    ACCT_LOAD     = 4'd6,
    ACCT_PREPARE  = 4'd7,
    ACCT_APPLY    = 4'd8
  } admission_state_e;

  // Per class outcome of an admission check.
  typedef struct packed {
    logic cap_exceeded;
    logic no_space;
    logic delay;
  } verdict_t;

  admission_state_e admission_state_q;
  hem_adm_req_t admission_q;
  logic [PART_W-1:0] window_partition_q;
  logic [C-1:0][COUNT_BITS-1:0] promised_q;
  reserve_t [C-1:0] take_reserve_q;
  logic commit;
  logic [PART_W-1:0] acct_partition_q;
  logic [CLASS_W-1:0] acct_class_q;
  logic acct_cap_q;
  count_t acct_value_q;

  assign row_partition_o = (admission_state_q inside {ACCT_LOAD, ACCT_PREPARE, ACCT_APPLY})
      ? acct_partition_q : admission_q.partition;

  // ADMISSION SEQUENCE
  // The partition row and the class sums are read once the sums have
  // settled. Frees wait from then until the answer, so nothing moves under
  // the check.
  logic adm_pending_q;
  logic pushed_q;  // a word returned since the last check began
  logic [$clog2(RETRY_CYCLES+1)-1:0] retry_q;
  logic acct_pending;
  verdict_t [C-1:0] verdict_q;
  logic any_cap_exceeded;
  logic any_no_space;
  logic any_wait;
  logic acct_refused;

  assign acct_pending = acct_write_valid_i && !acct_write_done_o;

  always_comb begin
    any_cap_exceeded = 1'b0;
    any_no_space     = 1'b0;
    any_wait         = 1'b0;
    for (int unsigned c = 0; c < C; c++) begin
      any_cap_exceeded = any_cap_exceeded || verdict_q[c].cap_exceeded;
      any_no_space     = any_no_space || verdict_q[c].no_space;
      any_wait         = any_wait || verdict_q[c].delay;
    end
  end

  assign commit = admission_state_q == ADMIT_DECIDE && !any_cap_exceeded && !any_no_space
      && !any_wait;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      admission_state_q  <= ADMIT_IDLE;
      admission_q        <= '0;
      adm_pending_q      <= 1'b0;
      adm_done_o         <= 1'b0;
      adm_rsp_o          <= '0;
      retry_q            <= '0;
      window_partition_q <= '0;
      pushed_q           <= 1'b0;
    end else begin
      // A word returning in the cycle of the snapshot is not in it.
      if (admission_state_q == ADMIT_PREPARE) begin
        pushed_q <= push_i;
      end else if (push_i) begin
        pushed_q <= 1'b1;
      end
      adm_done_o <= 1'b0;
      if (adm_valid_i) begin
        admission_q   <= adm_i;
        adm_pending_q <= 1'b1;
      end
      case (admission_state_q)
        ADMIT_IDLE: begin
          if (adm_pending_q) begin
            admission_state_q <= ADMIT_LOAD;
          end else if (acct_pending && !adm_valid_i) begin
            admission_state_q <= ACCT_LOAD;
          end
        end
        ADMIT_LOAD: begin
          if (settled_i) begin
            admission_state_q <= ADMIT_PREPARE;
          end
        end
        ADMIT_PREPARE: admission_state_q <= ADMIT_JUDGE;
        ADMIT_JUDGE:   admission_state_q <= ADMIT_DECIDE;
        ADMIT_DECIDE: begin
          if (any_cap_exceeded || any_no_space || !any_wait) begin
            adm_done_o <= 1'b1;
            adm_rsp_o.ok <= commit;
            adm_rsp_o.status  <= any_no_space ? ST_NO_SPACE
                : any_cap_exceeded ? ST_CAP_EXCEEDED : ST_SUCCESS;
            adm_pending_q <= 1'b0;
            admission_state_q <= ADMIT_IDLE;
            if (commit) begin
              window_partition_q <= admission_q.partition;
            end
          end else begin
            retry_q           <= ($clog2(RETRY_CYCLES + 1))'(RETRY_CYCLES);
            admission_state_q <= ADMIT_WAIT;
          end
        end
        ADMIT_WAIT: begin
          retry_q <= retry_q - 1'b1;
          if (retry_q == '0 || pushed_q || push_i) begin
            admission_state_q <= ADMIT_LOAD;
          end
        end
        ACCT_LOAD: begin
          if (settled_i) begin
            admission_state_q <= ACCT_PREPARE;
          end
        end
        ACCT_PREPARE:  admission_state_q <= ACCT_APPLY;
        ACCT_APPLY:    admission_state_q <= ADMIT_IDLE;
        default:       admission_state_q <= ADMIT_IDLE;
      endcase
    end
  end

  // Frees wait while an admission or account write is checked. A free in
  // the cycle an account write arrives is let in, because the write's check
  // waits for the sums to settle after it, and closing on the request would
  // put an input port straight on free_ready_o.
  assign handover_open_o = admission_state_q inside {ADMIT_IDLE, ADMIT_WAIT}
      && !(admission_state_q == ADMIT_IDLE && adm_pending_q);

  // ADMISSION CHECK
  // Per class, in two register stages. Shadow words draw on the reserve
  // first, every other word on the room beyond it. The room must also keep
  // the unused reservations of the other partitions. A shortfall that the
  // words in deferred free would cover makes the admission wait.
  margin_t [C-1:0] room_left_q;  // room after the words, with reservations kept
  margin_t [C-1:0] drained_left_q;  // the same once deferred free has drained
  margin_t [C-1:0] cap_left_q;
  margin_t [C-1:0] any_left_q;  // free words after the words, reservations ignored
  margin_t [C-1:0] any_drained_left_q;
  logic [C-1:0] counted_q;
  logic [C-1:0] shadow_only_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      room_left_q        <= '0;
      drained_left_q     <= '0;
      cap_left_q         <= '0;
      any_left_q         <= '0;
      any_drained_left_q <= '0;
      counted_q          <= '0;
      shadow_only_q      <= '0;
      take_reserve_q     <= '0;
      verdict_q          <= '0;
    end else begin
      if (admission_state_q == ADMIT_PREPARE) begin
        for (int unsigned c = 0; c < C; c++) begin
          margin_t spare;
          margin_t room;
          margin_t others;
          margin_t own_unused;
          margin_t need;
          margin_t shadow;
          margin_t count;
          margin_t back;
          margin_t drained_spare;
          margin_t drained_room;
          margin_t take;
          margin_t drained_take;

          count = margin_t'(admission_q.count[c]);
          shadow = margin_t'(admission_q.shadow[c]);
          need = count - shadow;
          spare = margin_t'(alloc_class_reserve(CFG, c)) - margin_t'(borrowed_i[c]);
          room = margin_t'(free_count_i[c]) - margin_t'(promised_q[c]) - spare;
          own_unused = (row_reservation_i[c] > row_used_i[c])
              ? margin_t'(row_reservation_i[c]) - margin_t'(row_used_i[c]) : '0;
          others = margin_t'(unused_total_i[c]) - own_unused;
          back = (count_t'(borrowed_i[c]) < deferred_i[c]) ? margin_t'(borrowed_i[c])
              : margin_t'(deferred_i[c]);
          drained_spare = spare + back;
          drained_room = room + margin_t'(deferred_i[c]) - back;
          take = (shadow < spare) ? shadow : spare;
          drained_take = (shadow < drained_spare) ? shadow : drained_spare;

          take_reserve_q[c] <= RESERVE_W'(take);
          room_left_q[c] <= room - others - (count - take);
          drained_left_q[c] <= drained_room - others - (count - drained_take);
          cap_left_q[c] <= margin_t'(row_cap_i[c]) - margin_t'(row_used_i[c]) - need;
          any_left_q[c] <= room + spare - count;
          any_drained_left_q[c] <= drained_room + drained_spare - count;
          counted_q[c] <= admission_q.count[c] != '0;
          shadow_only_q[c] <= admission_q.count[c] == admission_q.shadow[c];
        end
      end

      if (admission_state_q == ADMIT_JUDGE) begin
        for (int unsigned c = 0; c < C; c++) begin
          verdict_q[c] <= '0;
          if (!counted_q[c]) begin
            verdict_q[c] <= '0;
          end else if (shadow_only_q[c]) begin
            // Words that only replace unlinked words are never refused while
            // the class can hold them at all.
            verdict_q[c].delay <= any_left_q[c] < 0 && any_drained_left_q[c] >= 0;
            verdict_q[c].no_space <= any_drained_left_q[c] < 0;
          end else begin
            verdict_q[c].cap_exceeded <= cap_left_q[c] < 0;
            verdict_q[c].delay <= room_left_q[c] < 0 && drained_left_q[c] >= 0;
            verdict_q[c].no_space <= drained_left_q[c] < 0;
          end
        end
      end
    end
  end
  // ACCOUNT REGISTER WRITES
  // A reservation is refused when it exceeds the cap or when the words held
  // and reserved in the class would no longer fit beside the maintenance
  // reserve. A cap is refused below the reservation. Caps above the class
  // depth are kept as the depth.
  margin_t acct_spare_q;  // class words left once the write is applied
  logic acct_below_q;  // reservation above the cap, or cap below it
  logic acct_outside_q;
  logic set_value_clamp;

  assign set_value_clamp = 32'(acct_write_value_i) > 32'(alloc_class_depth(
      CFG, int'(acct_class_i)
  ));

  // Entry of the written class. A class outside the table reads 0 and the
  // write is refused.
  count_t class_used;
  count_t class_reservation;
  count_t class_cap;
  logic [SUM_W-1:0] class_used_total;
  logic [SUM_W-1:0] class_unused_total;

  always_comb begin
    class_used         = '0;
    class_reservation  = '0;
    class_cap          = '0;
    class_used_total   = '0;
    class_unused_total = '0;
    for (int unsigned c = 0; c < C; c++) begin
      if (acct_class_q == CLASS_W'(c)) begin
        class_used         = row_used_i[c];
        class_reservation  = row_reservation_i[c];
        class_cap          = row_cap_i[c];
        class_used_total   = used_total_i[c];
        class_unused_total = unused_total_i[c];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acct_partition_q     <= '0;
      acct_class_q         <= '0;
      acct_cap_q           <= 1'b0;
      acct_value_q         <= '0;
      acct_spare_q         <= '0;
      acct_below_q         <= 1'b0;
      acct_outside_q       <= 1'b0;
      acct_write_done_o    <= 1'b0;
      acct_write_refused_o <= 1'b0;
    end else begin
      acct_write_done_o <= 1'b0;
      if (admission_state_q == ADMIT_IDLE && acct_pending) begin
        acct_partition_q <= acct_partition_i;
        acct_class_q <= acct_class_i;
        acct_cap_q <= acct_write_cap_i;
        acct_value_q <= set_value_clamp ? count_t'(alloc_class_depth(
            CFG, int'(acct_class_i)
        )) : count_t'(acct_write_value_i);
        acct_outside_q   <= int'(acct_partition_i) >= P || int'(acct_class_i) >= C
            || (!acct_write_cap_i && 32'(acct_write_value_i) > 32'(alloc_class_depth(
            CFG, int'(acct_class_i)
        )));
      end
      if (admission_state_q == ACCT_PREPARE) begin
        margin_t held;
        margin_t old_unused;
        margin_t new_unused;
        held = margin_t'(class_used_total) + margin_t'(class_unused_total);
        old_unused = (class_reservation > class_used)
            ? margin_t'(class_reservation) - margin_t'(class_used) : '0;
        new_unused = (acct_value_q > class_used)
            ? margin_t'(acct_value_q) - margin_t'(class_used) : '0;
        acct_spare_q <= margin_t'(alloc_class_depth(
            CFG, int'(acct_class_q)
        )) - margin_t'(alloc_class_reserve(
            CFG, int'(acct_class_q)
        )) - held + old_unused - (acct_cap_q ? old_unused : new_unused);
        acct_below_q <= acct_cap_q ? acct_value_q < class_reservation : acct_value_q > class_cap;
      end
      if (admission_state_q == ACCT_APPLY) begin
        acct_write_done_o    <= 1'b1;
        acct_write_refused_o <= acct_refused;
      end
    end
  end

  assign acct_refused  = acct_outside_q || acct_below_q || (!acct_cap_q && acct_spare_q < 0);
  assign set_account_o = admission_state_q == ACCT_APPLY && !acct_refused;

  // PROMISED WORDS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      promised_q <= '0;
    end else begin
      for (int unsigned c = 0; c < C; c++) begin
        logic   take;
        count_t kept;  // promise after a commit

        // The pop request selects between sums of registers.
        take = pop_valid_i && pop_class_i == CLASS_W'(c);
        kept = commit ? promised_q[c] + count_t'(admission_q.count[c]) : promised_q[c];
        if (adm_release_i) begin
          promised_q[c] <= '0;
        end else if (take) begin
          promised_q[c] <= kept ^ count_t'(alloc_borrow_mask(ALLOC_WORD_W'(kept)));
        end else begin
          promised_q[c] <= kept;
        end
      end
    end
  end


  assign commit_o           = commit;
  assign charge_partition_o = admission_q.partition;
  assign charge_count_o     = admission_q.count;
  assign take_reserve_o     = take_reserve_q;
  assign promised_o         = promised_q;
  assign window_partition_o = window_partition_q;
  assign set_cap_o          = acct_cap_q;
  assign set_partition_o    = acct_partition_q;
  assign set_class_o        = acct_class_q;
  assign set_value_o        = acct_value_q;

  // ASSERTIONS
  // The lint reads the reset in disable iff as a synchronous use of rst_n.
  // verilator lint_off SYNCASYNCNET
`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n)
      adm_valid_i |-> !adm_pending_q && !(admission_state_q inside {
          ADMIT_LOAD, ADMIT_PREPARE, ADMIT_JUDGE, ADMIT_DECIDE, ADMIT_WAIT}))
  else $error("hem_alloc: admission while another is decided");

  assert property (@(posedge clk) disable iff (!rst_n)
      adm_release_i |-> !adm_pending_q && !adm_valid_i)
  else $error("hem_alloc: release while an admission is decided");

  assert property (@(posedge clk) disable iff (!rst_n) adm_valid_i |-> int'(adm_i.partition) < P)
  else $error("hem_alloc: admission of a partition outside the configuration");

  for (genvar c = 0; c < C; c++) begin : g_request_assert
    assert property (@(posedge clk) disable iff (!rst_n)
        adm_valid_i |-> adm_i.shadow[c] <= adm_i.count[c])
    else $error("hem_alloc: class %0d asks for more shadow words than words", c);
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      pop_valid_i |-> int'(pop_class_i) < C && promised_q[pop_class_i] != '0 && !adm_release_i)
  else $error("hem_alloc: pop of class %0d without an admitted word", pop_class_i);

  assert property (@(posedge clk) disable iff (!rst_n)
      pop_valid_i |-> admission_state_q inside {ADMIT_IDLE, ACCT_LOAD, ACCT_PREPARE, ACCT_APPLY}
      && !adm_pending_q)
  else $error("hem_alloc: pop outside an admission");

  assert property (@(posedge clk) disable iff (!rst_n)
      acct_write_valid_i && !acct_write_done_o |=> acct_write_valid_i && $stable(
      {acct_partition_i, acct_class_i, acct_write_cap_i, acct_write_value_i}
  ))
  else $error("hem_alloc: account write withdrawn or changed before its answer");

  assert property (@(posedge clk) disable iff (!rst_n) acct_write_done_o |-> acct_write_valid_i)
  else $error("hem_alloc: account write answer without a request");

  assert property (@(posedge clk) disable iff (!rst_n) adm_done_o |=> !adm_done_o)
  else $error("hem_alloc: admission answer longer than one cycle");
`endif
  // verilator lint_on SYNCASYNCNET

endmodule
