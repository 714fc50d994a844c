// Node allocator: free lists per class, admission against partition accounts, and deferred free.
module hem_alloc
  import hem_pkg::*;
#(
    parameter hem_cfg_t CFG = HEM_CFG_FULL,
    localparam int unsigned ACCT_W = 17  // account register fields
) (
    input  logic                       clk,
    input  logic                       rst_n,
    output logic                       init_done_o,
    input  logic                       adm_valid_i,
    input  hem_adm_req_t               adm_i,
    output logic                       adm_done_o,
    output hem_adm_rsp_t               adm_rsp_o,
    input  logic                       adm_release_i,
    input  logic                       pop_valid_i,
    input  logic         [CLASS_W-1:0] pop_class_i,
    output logic                       pop_done_o,
    output logic         [  PTR_W-1:0] pop_ptr_o,
    input  logic                       free_valid_i,
    output logic                       free_ready_o,
    input  hem_free_t                  free_i,
    input  logic         [ PART_W-1:0] acct_partition_i,
    input  logic         [CLASS_W-1:0] acct_class_i,
    input  logic                       acct_write_valid_i,
    input  logic                       acct_write_cap_i,
    input  logic         [       31:0] acct_write_value_i,
    output logic                       acct_write_done_o,
    output logic                       acct_write_refused_o,
    output logic         [ ACCT_W-1:0] acct_reservation_o,
    output logic         [ ACCT_W-1:0] acct_cap_o,
    output logic         [ ACCT_W-1:0] acct_used_o,
    output logic         [ ACCT_W-1:0] class_free_o,
    output logic         [ ACCT_W-1:0] class_deferred_o
);

  // CLASS GEOMETRY
  localparam int unsigned C = NUM_CLASSES;
  localparam int unsigned P = CFG.partitions;

  function automatic int unsigned class_depth(int unsigned class_id);
    if (class_id == CLASS_OVF) begin
      return CFG.ovf_entries;
    end
    if (class_id < MAX_STAGES) begin
      return has_memory(CFG, FAM_V6, class_id) ? depth(CFG, FAM_V6, class_id) : 0;
    end
    return has_memory(
        CFG, FAM_V4, class_id - MAX_STAGES
    ) ? depth(
        CFG, FAM_V4, class_id - MAX_STAGES
    ) : 0;
  endfunction

  // Two words of every tree class are kept for the shadow words of a split,
  // merge or borrow. The overflow table needs none.
  function automatic int unsigned class_reserve(int unsigned class_id);
    return (class_id != CLASS_OVF && class_depth(class_id) != 0) ? 2 : 0;
  endfunction

  function automatic int unsigned deepest();
    int unsigned most;
    most = P;
    for (int unsigned c = 0; c < C; c++) begin
      if (class_depth(c) > most) begin
        most = class_depth(c);
      end
    end
    return most;
  endfunction

  localparam int unsigned INIT_LEN = deepest();
  localparam int unsigned WORD_COUNT_W = $clog2(INIT_LEN + 1);
  localparam int unsigned NODE_PTR_W = CFG.ptr_w;
  localparam int unsigned SUM_W = WORD_COUNT_W + 1;
  localparam int unsigned MARGIN_W = WORD_COUNT_W + 3;  // signed room arithmetic
  localparam int unsigned RESERVE_W = 2;
  localparam int unsigned RETRY_CYCLES = 4;  // most frees let in between two tries of a waiting admission

  // DEFERRED FREE
  // A word handed over in cycle t is pushed on its free list in cycle
  // t + RELEASE_DELAY or later, when no lookup can still hold its address.
  localparam int unsigned RELEASE_DELAY = lookup_latency(CFG) + CFG.frame_len;
  localparam int unsigned STAMP_W = $clog2(RELEASE_DELAY + 1) + 3;
  localparam int unsigned DEFERRED_DEPTH = 32;
  localparam int unsigned DEFERRED_IDX_W = $clog2(DEFERRED_DEPTH);

  typedef logic [WORD_COUNT_W-1:0] count_t;
  typedef logic signed [MARGIN_W-1:0] margin_t;
  typedef logic [NODE_PTR_W-1:0] ptr_t;
  typedef logic [STAMP_W-1:0] stamp_t;
  typedef logic [RESERVE_W-1:0] reserve_t;

  typedef struct packed {
    logic [CLASS_W-1:0] class_id;
    ptr_t               ptr;
    stamp_t             stamp;
  } deferred_t;

  localparam int unsigned DEFERRED_W = $bits(deferred_t);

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

  // INIT
  logic   init_q;
  count_t init_idx_q;
  logic   init_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_q      <= 1'b1;
      init_idx_q  <= '0;
      init_done_q <= 1'b0;
    end else if (init_q) begin
      if (init_idx_q == count_t'(INIT_LEN - 1)) begin
        init_q      <= 1'b0;
        init_done_q <= 1'b1;
      end
      init_idx_q <= init_idx_q + 1'b1;
    end
  end

  assign init_done_o = init_done_q;

  // CYCLE STAMP
  stamp_t now_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q <= '0;
    end else begin
      now_q <= now_q + 1'b1;
    end
  end

  // SHARED STATE
  admission_state_e admission_state_q;
  logic free_fire;
  logic push_fire[C];
  count_t free_q[C];
  logic any_push;
  logic [CLASS_W-1:0] rel_class_q;
  ptr_t rel_ptr_q;
  logic rel_valid_q;

  // ACCOUNTS
  logic charge;
  logic refund;
  logic set_account;
  logic [PART_W-1:0] window_partition_q;  // partition of the open admission window
  logic [C-1:0][WORD_COUNT_W-1:0] promised_q;
  hem_adm_req_t admission_q;
  count_t [C-1:0] row_used;
  count_t [C-1:0] row_reservation;
  count_t [C-1:0] row_cap;
  logic [C-1:0][SUM_W-1:0] unused_total;
  logic [C-1:0][SUM_W-1:0] used_total;
  logic settled;
  logic [PART_W-1:0] row_partition;
  logic [PART_W-1:0] acct_partition_q;
  logic [CLASS_W-1:0] acct_class_q;
  logic acct_cap_q;
  count_t acct_value_q;
  count_t read_used;
  count_t read_reservation;
  count_t read_cap;

  assign row_partition = (admission_state_q inside {ACCT_LOAD, ACCT_PREPARE, ACCT_APPLY})
      ? acct_partition_q : admission_q.partition;

  hem_alloc_accounts #(
      .CFG       (CFG),
      .COUNT_BITS(WORD_COUNT_W)
  ) u_accounts (
      .clk               (clk),
      .rst_n             (rst_n),
      .charge_i          (charge),
      .charge_partition_i(admission_q.partition),
      .charge_count_i    (admission_q.count),
      .refund_i          (refund),
      .refund_partition_i(window_partition_q),
      .refund_count_i    (promised_q),
      .credit_i          (free_fire),
      .credit_partition_i(free_i.partition),
      .credit_class_i    (free_i.class_id),
      .set_i             (set_account),
      .set_cap_i         (acct_cap_q),
      .set_partition_i   (acct_partition_q),
      .set_class_i       (acct_class_q),
      .set_value_i       (acct_value_q),
      .row_partition_i   (row_partition),
      .row_used_o        (row_used),
      .row_reservation_o (row_reservation),
      .row_cap_o         (row_cap),
      .unused_total_o    (unused_total),
      .used_total_o      (used_total),
      .settled_o         (settled),
      .read_partition_i  (acct_partition_i),
      .read_class_i      (acct_class_i),
      .read_used_o       (read_used),
      .read_reservation_o(read_reservation),
      .read_cap_o        (read_cap)
  );

  // RESERVE AND DEFERRED COUNTS
  // A class lends its reserve words to shadow words only. Borrowed words
  // come back with the next words that return to the class.
  reserve_t [C-1:0] borrowed_q;
  count_t [C-1:0] deferred_q;
  reserve_t [C-1:0] take_reserve_q;
  logic commit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      borrowed_q <= '0;
      deferred_q <= '0;
    end else begin
      for (int unsigned c = 0; c < C; c++) begin
        logic [RESERVE_W:0] lent;
        lent = {1'b0, borrowed_q[c]} + ((commit) ? {1'b0, take_reserve_q[c]} : '0);
        if (push_fire[c] && lent != '0) begin
          lent = lent - 1'b1;
        end
        if (adm_release_i) begin
          lent = (32'(lent) > 32'(promised_q[c])) ? lent - (RESERVE_W + 1)'(promised_q[c]) : '0;
        end
        borrowed_q[c] <= RESERVE_W'(lent);
        deferred_q[c] <= deferred_q[c] + count_t'(free_fire && free_i.class_id == CLASS_W'(c))
            - count_t'(push_fire[c]);
      end
    end
  end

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
  assign charge = commit;
  assign refund = adm_release_i;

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
        pushed_q <= any_push;
      end else if (any_push) begin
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
          if (settled) begin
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
          if (retry_q == '0 || pushed_q || any_push) begin
            admission_state_q <= ADMIT_LOAD;
          end
        end
        ACCT_LOAD: begin
          if (settled) begin
            admission_state_q <= ACCT_PREPARE;
          end
        end
        ACCT_PREPARE:  admission_state_q <= ACCT_APPLY;
        ACCT_APPLY:    admission_state_q <= ADMIT_IDLE;
        default:       admission_state_q <= ADMIT_IDLE;
      endcase
    end
  end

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
          spare = margin_t'(class_reserve(c)) - margin_t'(borrowed_q[c]);
          room = margin_t'(free_q[c]) - margin_t'(promised_q[c]) - spare;
          own_unused = (row_reservation[c] > row_used[c])
              ? margin_t'(row_reservation[c]) - margin_t'(row_used[c]) : '0;
          others = margin_t'(unused_total[c]) - own_unused;
          back = (count_t'(borrowed_q[c]) < deferred_q[c]) ? margin_t'(borrowed_q[c])
              : margin_t'(deferred_q[c]);
          drained_spare = spare + back;
          drained_room = room + margin_t'(deferred_q[c]) - back;
          take = (shadow < spare) ? shadow : spare;
          drained_take = (shadow < drained_spare) ? shadow : drained_spare;

          take_reserve_q[c] <= RESERVE_W'(take);
          room_left_q[c] <= room - others - (count - take);
          drained_left_q[c] <= drained_room - others - (count - drained_take);
          cap_left_q[c] <= margin_t'(row_cap[c]) - margin_t'(row_used[c]) - need;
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

  assign set_value_clamp = acct_write_value_i > 32'(class_depth(int'(acct_class_i)));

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
        class_used         = row_used[c];
        class_reservation  = row_reservation[c];
        class_cap          = row_cap[c];
        class_used_total   = used_total[c];
        class_unused_total = unused_total[c];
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
        acct_value_q <= set_value_clamp ? count_t'(class_depth(
            int'(acct_class_i)
        )) : count_t'(acct_write_value_i);
        acct_outside_q   <= int'(acct_partition_i) >= P || int'(acct_class_i) >= C
            || (!acct_write_cap_i && acct_write_value_i > 32'(class_depth(
            int'(acct_class_i)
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
        acct_spare_q <= margin_t'(class_depth(
            int'(acct_class_q)
        )) - margin_t'(class_reserve(
            int'(acct_class_q)
        )) - held + old_unused - (acct_cap_q ? old_unused : new_unused);
        acct_below_q <= acct_cap_q ? acct_value_q < class_reservation : acct_value_q > class_cap;
      end
      if (admission_state_q == ACCT_APPLY) begin
        acct_write_done_o    <= 1'b1;
        acct_write_refused_o <= acct_refused;
      end
    end
  end

  assign acct_refused = acct_outside_q || acct_below_q || (!acct_cap_q && acct_spare_q < 0);
  assign set_account  = admission_state_q == ACCT_APPLY && !acct_refused;

  // HOST READ
  always_comb begin
    acct_reservation_o = ACCT_W'(read_reservation);
    acct_cap_o         = ACCT_W'(read_cap);
    acct_used_o        = ACCT_W'(read_used);
    class_free_o       = '0;
    class_deferred_o   = '0;
    for (int unsigned c = 0; c < C; c++) begin
      if (acct_class_i == CLASS_W'(c)) begin
        class_free_o     = ACCT_W'(free_q[c]);
        class_deferred_o = ACCT_W'(deferred_q[c]);
      end
    end
  end

  // PROMISED WORDS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      promised_q <= '0;
    end else begin
      for (int unsigned c = 0; c < C; c++) begin
        logic take;
        take = pop_valid_i && pop_class_i == CLASS_W'(c);
        if (adm_release_i) begin
          promised_q[c] <= '0;
        end else if (commit) begin
          promised_q[c] <= promised_q[c] + count_t'(admission_q.count[c]) - count_t'(take);
        end else if (take) begin
          promised_q[c] <= promised_q[c] - 1'b1;
        end
      end
    end
  end

  // HANDOVER
  // The queue keeps room for the words between its memory and the free
  // lists. Frees also wait while an admission or account write is checked.
  logic head_valid_q;
  deferred_t head_q;
  logic head_due;
  logic dequeue;
  logic [DEFERRED_IDX_W:0] stored_q;  // written and not yet read
  logic read_inflight_q;

  assign free_ready_o = !init_q && admission_state_q inside {ADMIT_IDLE, ADMIT_WAIT}
      && int'(stored_q) + 32'(head_valid_q) + 32'(read_inflight_q) < DEFERRED_DEPTH - 1
      && !(admission_state_q == ADMIT_IDLE && (adm_pending_q || acct_pending));
  assign free_fire = free_valid_i && free_ready_o;

  assign head_due = head_valid_q && (now_q - head_q.stamp) >= stamp_t'(RELEASE_DELAY);
  assign dequeue = head_due && !rel_valid_q && !init_q;

  // DEFERRED QUEUE
  // Handovers always write. The head is read ahead into a register, and only
  // from slots written in an earlier cycle.
  logic [DEFERRED_IDX_W-1:0] wr_ptr_q;
  logic [DEFERRED_IDX_W-1:0] rd_ptr_q;
  logic deferred_read;
  deferred_t deferred_wdata;
  deferred_t deferred_rdata;

  assign deferred_read = stored_q != '0 && !read_inflight_q && (!head_valid_q || dequeue);

  always_comb begin
    deferred_wdata.class_id = free_i.class_id;
    deferred_wdata.ptr      = ptr_t'(free_i.ptr);
    deferred_wdata.stamp    = now_q;
  end

  hem_ram_1r1w #(
      .WIDTH(DEFERRED_W),
      .DEPTH(DEFERRED_DEPTH)
  ) u_deferred_ram (
      .clk      (clk),
      .rst_n    (rst_n),
      .rd_en_i  (deferred_read),
      .rd_addr_i(rd_ptr_q),
      .rd_data_o(deferred_rdata),
      .wr_en_i  (free_fire),
      .wr_addr_i(wr_ptr_q),
      .wr_data_i(deferred_wdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q        <= '0;
      rd_ptr_q        <= '0;
      stored_q        <= '0;
      read_inflight_q <= 1'b0;
      head_valid_q    <= 1'b0;
      head_q          <= '0;
    end else begin
      if (free_fire) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (deferred_read) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      stored_q <= stored_q + (DEFERRED_IDX_W + 1)'(free_fire) - (DEFERRED_IDX_W + 1)'(deferred_read);
      read_inflight_q <= deferred_read;
      if (read_inflight_q) begin
        head_valid_q <= 1'b1;
        head_q       <= deferred_rdata;
      end else if (dequeue) begin
        head_valid_q <= 1'b0;
      end
    end
  end

  // RELEASE STAGE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_valid_q <= 1'b0;
      rel_class_q <= '0;
      rel_ptr_q   <= '0;
    end else if (dequeue) begin
      rel_valid_q <= 1'b1;
      rel_class_q <= head_q.class_id;
      rel_ptr_q   <= head_q.ptr;
    end else if (any_push) begin
      rel_valid_q <= 1'b0;
    end
  end

  // FREE LISTS
  // Each list is a stack in its own memory. A pop reads the top word and the
  // pointer leaves one cycle later through a register. A release waits for
  // a cycle in which its class is not popped.
  ptr_t stack_rdata[C];
  logic pop_read_q;
  logic [CLASS_W-1:0] pop_class_q;

  for (genvar c = 0; c < C; c++) begin : g_class
    localparam int unsigned DEPTH = class_depth(c);

    if (DEPTH != 0) begin : g_list
      localparam int unsigned STACK_ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

      count_t free_count_q;
      logic pop_fire;
      logic en;
      logic write;
      logic [STACK_ADDR_W-1:0] addr;
      ptr_t wdata;

      assign pop_fire = pop_valid_i && pop_class_i == CLASS_W'(c) && !init_q;
      assign push_fire[c] = rel_valid_q && rel_class_q == CLASS_W'(c) && !pop_fire && !init_q;

      always_comb begin
        en    = 1'b0;
        write = 1'b0;
        addr  = '0;
        wdata = '0;
        if (init_q) begin
          en    = int'(init_idx_q) < DEPTH;
          write = 1'b1;
          addr  = STACK_ADDR_W'(init_idx_q);
          wdata = ptr_t'(init_idx_q);
        end else if (pop_fire) begin
          en   = 1'b1;
          addr = STACK_ADDR_W'(free_count_q - 1'b1);
        end else if (push_fire[c]) begin
          en    = 1'b1;
          write = 1'b1;
          addr  = STACK_ADDR_W'(free_count_q);
          wdata = rel_ptr_q;
        end
      end

      hem_ram_sp #(
          .WIDTH(NODE_PTR_W),
          .DEPTH(DEPTH)
      ) u_stack (
          .clk    (clk),
          .rst_n  (rst_n),
          .en_i   (en),
          .write_i(write),
          .addr_i (addr),
          .wdata_i(wdata),
          .rdata_o(stack_rdata[c])
      );

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          free_count_q <= '0;
        end else if (init_q) begin
          if (int'(init_idx_q) < DEPTH) begin
            free_count_q <= free_count_q + 1'b1;
          end
        end else if (pop_fire) begin
          free_count_q <= free_count_q - 1'b1;
        end else if (push_fire[c]) begin
          free_count_q <= free_count_q + 1'b1;
        end
      end

      assign free_q[c] = free_count_q;
    end else begin : g_none
      assign push_fire[c]   = 1'b0;
      assign stack_rdata[c] = '0;
      assign free_q[c]      = '0;
    end
  end

  always_comb begin
    any_push = 1'b0;
    for (int unsigned c = 0; c < C; c++) begin
      any_push = any_push || push_fire[c];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pop_read_q  <= 1'b0;
      pop_class_q <= '0;
      pop_done_o  <= 1'b0;
      pop_ptr_o   <= '0;
    end else begin
      pop_read_q  <= pop_valid_i;
      pop_class_q <= pop_class_i;
      pop_done_o  <= pop_read_q;
      for (int unsigned c = 0; c < C; c++) begin
        if (pop_read_q && pop_class_q == CLASS_W'(c)) begin
          pop_ptr_o <= PTR_W'(stack_rdata[c]);
        end
      end
    end
  end

  // ASSERTIONS
  // The lint reads the reset in disable iff as a synchronous use of rst_n.
  // verilator lint_off SYNCASYNCNET
`ifndef SYNTHESIS
  initial begin
    assert (NODE_PTR_W <= PTR_W && (1 << NODE_PTR_W) >= INIT_LEN)
    else $error("hem_alloc: pointer width %0d does not cover the deepest class", NODE_PTR_W);
    assert (P <= (1 << PART_W))
    else $error("hem_alloc: too many partitions");
    assert (WORD_COUNT_W <= ACCT_W)
    else $error("hem_alloc: account fields narrower than the word counts");
  end

  assert property (@(posedge clk) disable iff (!rst_n) adm_valid_i |-> init_done_q)
  else $error("hem_alloc: admission before init done");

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
      free_valid_i |-> int'(free_i.class_id) < C && class_depth(
      int'(free_i.class_id)
  ) != 0 && int'(free_i.ptr) < class_depth(
      int'(free_i.class_id)
  ) && int'(free_i.partition) < P)
  else $error("hem_alloc: free of a word outside every class");

  assert property (@(posedge clk) disable iff (!rst_n)
      free_valid_i && !free_ready_o |=> free_valid_i && $stable(
      free_i
  ))
  else $error("hem_alloc: free withdrawn or changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n)
      free_fire |-> int'(stored_q) + (head_valid_q ? 1 : 0) + (read_inflight_q ? 1 : 0) < DEFERRED_DEPTH)
  else $error("hem_alloc: deferred queue overflow");

  assert property (@(posedge clk) disable iff (!rst_n)
      head_valid_q |-> (now_q - head_q.stamp) < stamp_t'(2 ** STAMP_W - 2))
  else $error("hem_alloc: deferred head waited too long for its stamp");

  assert property (@(posedge clk) disable iff (!rst_n)
      acct_write_valid_i && !acct_write_done_o |=> acct_write_valid_i && $stable(
      {acct_partition_i, acct_class_i, acct_write_cap_i, acct_write_value_i}
  ))
  else $error("hem_alloc: account write withdrawn or changed before its answer");

  assert property (@(posedge clk) disable iff (!rst_n) acct_write_done_o |-> acct_write_valid_i)
  else $error("hem_alloc: account write answer without a request");

  assert property (@(posedge clk) disable iff (!rst_n) adm_done_o |=> !adm_done_o)
  else $error("hem_alloc: admission answer longer than one cycle");

  assert property (@(posedge clk) disable iff (!rst_n) init_done_q |=> init_done_q)
  else $error("hem_alloc: init done dropped");

  // OWNERSHIP
  // Every word of a class is on its free list, deferred, or in the tree from
  // its pop until its handover.
  count_t [C-1:0] tree_words;
  count_t [C-1:0] queued_words;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tree_words   <= '0;
      queued_words <= '0;
    end else begin
      for (int unsigned c = 0; c < C; c++) begin
        tree_words[c] <= tree_words[c] + count_t'(pop_valid_i && pop_class_i == CLASS_W'(c))
            - count_t'(free_fire && free_i.class_id == CLASS_W'(c));
        queued_words[c] <= queued_words[c]
            + count_t'(free_fire && free_i.class_id == CLASS_W'(c)) - count_t'(push_fire[c]);
      end
    end
  end

  for (genvar c = 0; c < C; c++) begin : g_assert
    assert property (@(posedge clk) disable iff (!rst_n)
        init_done_q |-> int'(free_q[c]) + int'(tree_words[c]) + int'(queued_words[c])
        == class_depth(
        c
    ))
    else
      $error(
          "hem_alloc: class %0d holds %0d free, %0d tree and %0d deferred words",
          c,
          free_q[c],
          tree_words[c],
          queued_words[c]
      );

    assert property (@(posedge clk) disable iff (!rst_n) queued_words[c] == deferred_q[c])
    else $error("hem_alloc: deferred count of class %0d is off", c);

    // The reserve is a floor under every word but the borrowed shadow words.
    assert property (@(posedge clk) disable iff (!rst_n)
        init_done_q |-> int'(free_q[c]) + int'(borrowed_q[c]) >= int'(promised_q[c]) + class_reserve(
        c
    ) && int'(borrowed_q[c]) <= class_reserve(
        c
    ))
    else $error("hem_alloc: class %0d free list below its promise and reserve", c);

    assert property (@(posedge clk) disable iff (!rst_n)
        free_fire && free_i.class_id == CLASS_W'(c) |-> tree_words[c] != '0)
    else $error("hem_alloc: free of class %0d with no word in the tree", c);
  end
`endif
  // verilator lint_on SYNCASYNCNET

endmodule
