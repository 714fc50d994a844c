// Node allocator: free lists per class, admission against partition accounts, and deferred free.
module hem_alloc
  import hem_pkg::*;
  import hem_alloc_pkg::*;
#(
    parameter hem_cfg_t CFG = HEM_CFG_FULL,
    localparam int unsigned ACCT_W = ALLOC_WORD_W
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
    input  logic         [ PART_W-1:0] acct_partition_i,      // select as written this cycle
    input  logic         [CLASS_W-1:0] acct_class_i,
    input  logic                       acct_write_valid_i,
    input  logic                       acct_write_cap_i,
    input  logic         [ ACCT_W-1:0] acct_write_value_i,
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

  function automatic int unsigned deepest();
    int unsigned most;
    most = P;
    for (int unsigned c = 0; c < C; c++) begin
      if (alloc_class_depth(CFG, c) > most) begin
        most = alloc_class_depth(CFG, c);
      end
    end
    return most;
  endfunction

  localparam int unsigned INIT_LEN = deepest();
  localparam int unsigned WORD_COUNT_W = $clog2(INIT_LEN + 1);
  localparam int unsigned NODE_PTR_W = CFG.ptr_w;
  localparam int unsigned SUM_W = WORD_COUNT_W + 1;
  localparam int unsigned RESERVE_W = ALLOC_RESERVE_W;
  localparam int unsigned DEFERRED_DEPTH = 32;
  localparam int unsigned DEFERRED_IDX_W = $clog2(DEFERRED_DEPTH);

  typedef logic [WORD_COUNT_W-1:0] count_t;
  typedef logic [NODE_PTR_W-1:0] ptr_t;
  typedef logic [RESERVE_W-1:0] reserve_t;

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

  // SHARED STATE
  logic free_fire;
  logic [C-1:0] push_fire;
  count_t [C-1:0] free_count;
  count_t free_q[C];
  logic any_push;
  logic [CLASS_W-1:0] rel_class_q;
  ptr_t rel_ptr_q;
  logic rel_valid_q;
  logic [DEFERRED_IDX_W:0] stored_q;  // written and not yet read
  logic head_valid_q;
  logic read_inflight_q;
  logic handover_open;

  for (genvar c = 0; c < C; c++) begin : g_free
    assign free_q[c] = free_count[c];
  end

  assign any_push = |push_fire;

  // ACCOUNT SELECT
  // The select is registered here, in step with the register file's own
  // copy, so that the host read below starts from a register.
  logic [ PART_W-1:0] select_partition_q;
  logic [CLASS_W-1:0] select_class_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      select_partition_q <= '0;
      select_class_q     <= '0;
    end else begin
      select_partition_q <= acct_partition_i;
      select_class_q     <= acct_class_i;
    end
  end

  // ACCOUNTS
  logic commit;
  logic set_account;
  logic [PART_W-1:0] window_partition_q;  // partition of the open admission window
  logic [C-1:0][WORD_COUNT_W-1:0] promised_q;
  logic [PART_W-1:0] charge_partition;
  logic [C-1:0][2:0] charge_count;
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

  hem_alloc_accounts #(
      .CFG       (CFG),
      .COUNT_BITS(WORD_COUNT_W)
  ) u_accounts (
      .clk               (clk),
      .rst_n             (rst_n),
      .charge_i          (commit),
      .charge_partition_i(charge_partition),
      .charge_count_i    (charge_count),
      .refund_i          (adm_release_i),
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
      .read_partition_i  (select_partition_q),
      .read_class_i      (select_class_q),
      .read_used_o       (read_used),
      .read_reservation_o(read_reservation),
      .read_cap_o        (read_cap)
  );

  // RESERVE AND DEFERRED COUNTS
  // A class lends its reserve words to shadow words only. Borrowed words
  // come back with the next words that return to the class.
  reserve_t [C-1:0] borrowed_q;
  count_t   [C-1:0] deferred_q;
  reserve_t [C-1:0] take_reserve_q;
  count_t   [C-1:0] deferred_kept;  // deferred count after the push of this cycle

  // A handover only selects between counts that come from registers.
  for (genvar c = 0; c < C; c++) begin : g_deferred
    assign deferred_kept[c] = deferred_q[c] - count_t'(push_fire[c]);
  end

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
        if (free_fire && free_i.class_id == CLASS_W'(c)) begin
          deferred_q[c] <= deferred_kept[c] + 1'b1;
        end else begin
          deferred_q[c] <= deferred_kept[c];
        end
      end
    end
  end

  // ADMISSION
  hem_alloc_admit #(
      .CFG       (CFG),
      .COUNT_BITS(WORD_COUNT_W)
  ) u_admit (
      .clk                 (clk),
      .rst_n               (rst_n),
      .adm_valid_i         (adm_valid_i),
      .adm_i               (adm_i),
      .adm_done_o          (adm_done_o),
      .adm_rsp_o           (adm_rsp_o),
      .adm_release_i       (adm_release_i),
      .pop_valid_i         (pop_valid_i),
      .pop_class_i         (pop_class_i),
      .acct_partition_i    (select_partition_q),
      .acct_class_i        (select_class_q),
      .acct_write_valid_i  (acct_write_valid_i),
      .acct_write_cap_i    (acct_write_cap_i),
      .acct_write_value_i  (acct_write_value_i),
      .acct_write_done_o   (acct_write_done_o),
      .acct_write_refused_o(acct_write_refused_o),
      .free_count_i        (free_count),
      .borrowed_i          (borrowed_q),
      .deferred_i          (deferred_q),
      .push_i              (any_push),
      .handover_open_o     (handover_open),
      .row_partition_o     (row_partition),
      .settled_i           (settled),
      .row_used_i          (row_used),
      .row_reservation_i   (row_reservation),
      .row_cap_i           (row_cap),
      .unused_total_i      (unused_total),
      .used_total_i        (used_total),
      .commit_o            (commit),
      .charge_partition_o  (charge_partition),
      .charge_count_o      (charge_count),
      .take_reserve_o      (take_reserve_q),
      .promised_o          (promised_q),
      .window_partition_o  (window_partition_q),
      .set_account_o       (set_account),
      .set_cap_o           (acct_cap_q),
      .set_partition_o     (acct_partition_q),
      .set_class_o         (acct_class_q),
      .set_value_o         (acct_value_q)
  );

  // HOST READ
  // The selected entry is registered, so a read shows it one cycle after
  // the select register changes.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acct_reservation_o <= '0;
      acct_cap_o         <= '0;
      acct_used_o        <= '0;
      class_free_o       <= '0;
      class_deferred_o   <= '0;
    end else begin
      acct_reservation_o <= ACCT_W'(read_reservation);
      acct_cap_o         <= ACCT_W'(read_cap);
      acct_used_o        <= ACCT_W'(read_used);
      class_free_o       <= '0;
      class_deferred_o   <= '0;
      for (int unsigned c = 0; c < C; c++) begin
        if (select_class_q == CLASS_W'(c)) begin
          class_free_o     <= ACCT_W'(free_q[c]);
          class_deferred_o <= ACCT_W'(deferred_q[c]);
        end
      end
    end
  end

  // HANDOVER
  // The queue keeps room for the words between its memory and the free
  // lists. Frees also wait while an admission or account write is checked.
  assign free_ready_o = !init_q && handover_open
      && int'(stored_q) + 32'(head_valid_q) + 32'(read_inflight_q) < DEFERRED_DEPTH - 1;
  assign free_fire = free_valid_i && free_ready_o;

  hem_alloc_deferred #(
      .CFG  (CFG),
      .DEPTH(DEFERRED_DEPTH)
  ) u_deferred (
      .clk             (clk),
      .rst_n           (rst_n),
      .init_i          (init_q),
      .handover_valid_i(free_fire),
      .handover_class_i(free_i.class_id),
      .handover_ptr_i  (ptr_t'(free_i.ptr)),
      .stored_o        (stored_q),
      .head_valid_o    (head_valid_q),
      .read_inflight_o (read_inflight_q),
      .release_valid_o (rel_valid_q),
      .release_class_o (rel_class_q),
      .release_ptr_o   (rel_ptr_q),
      .release_taken_i (any_push)
  );

  // FREE LISTS
  logic [C-1:0] armed;

  for (genvar c = 0; c < C; c++) begin : g_armed
    assign armed[c] = promised_q[c] != '0;
  end

  hem_alloc_lists #(
      .CFG       (CFG),
      .COUNT_BITS(WORD_COUNT_W)
  ) u_lists (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_i         (init_q),
      .init_idx_i     (init_idx_q),
      .pop_valid_i    (pop_valid_i),
      .pop_class_i    (pop_class_i),
      .armed_i        (armed),
      .pop_done_o     (pop_done_o),
      .pop_ptr_o      (pop_ptr_o),
      .release_valid_i(rel_valid_q),
      .release_class_i(rel_class_q),
      .release_ptr_i  (rel_ptr_q),
      .push_o         (push_fire),
      .free_count_o   (free_count)
  );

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
      free_valid_i |-> int'(free_i.class_id) < C && alloc_class_depth(
      CFG, int'(free_i.class_id)
  ) != 0 && int'(free_i.ptr) < alloc_class_depth(
      CFG, int'(free_i.class_id)
  ) && int'(free_i.partition) < P)
  else $error("hem_alloc: free of a word outside every class");

  assert property (@(posedge clk) disable iff (!rst_n)
      free_valid_i && !free_ready_o |=> free_valid_i && $stable(
      free_i
  ))
  else $error("hem_alloc: free withdrawn or changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n) init_done_q |=> init_done_q)
  else $error("hem_alloc: init done dropped");

  assert property (@(posedge clk) disable iff (!rst_n)
      acct_write_valid_i |-> acct_partition_i == select_partition_q && acct_class_i == select_class_q)
  else $error("hem_alloc: account select changed under a reservation or cap write");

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
        == alloc_class_depth(
        CFG, c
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
        init_done_q |-> int'(free_q[c]) + int'(borrowed_q[c]) >= int'(promised_q[c]) + alloc_class_reserve(
        CFG, c
    ) && int'(borrowed_q[c]) <= alloc_class_reserve(
        CFG, c
    ))
    else $error("hem_alloc: class %0d free list below its promise and reserve", c);

    assert property (@(posedge clk) disable iff (!rst_n)
        free_fire && free_i.class_id == CLASS_W'(c) |-> tree_words[c] != '0)
    else $error("hem_alloc: free of class %0d with no word in the tree", c);
  end
`endif
  // verilator lint_on SYNCASYNCNET

endmodule
