// Proof harness of the node allocator with free admissions, pops and frees.
module tb_formal_alloc
  import hem_pkg::*;
  import hem_proof_pkg::*;
  import hem_alloc_pkg::*;
#(
    parameter hem_cfg_t CFG = alloc_proof_cfg(),
    parameter bit INVARIANTS = 1'b0,  // assert the invariants that make the proof inductive
    localparam int unsigned C = NUM_CLASSES
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       adm_valid_i,
    input hem_adm_req_t               adm_i,
    input logic                       adm_release_i,
    input logic                       pop_valid_i,
    input logic         [CLASS_W-1:0] pop_class_i,
    input logic                       free_valid_i,
    input hem_free_t                  free_i
);

  // Account registers are left at their reset values, which admit every
  // partition to the whole class. Their rule has its own unit test.

  // Admissions ask for words of these classes only: the first IPv6 class,
  // which has a maintenance reserve, and the overflow class, which has none.
  // Every class has its own copy of the list logic, so the others add state
  // and no new behaviour.
  localparam logic [C-1:0] ACTIVE = C'(1) | (C'(1) << CLASS_OVF);

  logic init_done_o;
  logic adm_done_o;
  hem_adm_rsp_t adm_rsp_o;
  logic pop_done_o;
  logic [PTR_W-1:0] pop_ptr_o;
  logic free_ready_o;
  logic acct_write_done_o;
  logic acct_write_refused_o;
  logic [ALLOC_WORD_W-1:0] acct_reservation_o;
  logic [ALLOC_WORD_W-1:0] acct_cap_o;
  logic [ALLOC_WORD_W-1:0] acct_used_o;
  logic [ALLOC_WORD_W-1:0] class_free_o;
  logic [ALLOC_WORD_W-1:0] class_deferred_o;

  hem_alloc #(
      .CFG(CFG)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .init_done_o  (init_done_o),
      .adm_valid_i  (adm_valid_i),
      .adm_i        (adm_i),
      .adm_done_o   (adm_done_o),
      .adm_rsp_o    (adm_rsp_o),
      .adm_release_i(adm_release_i),
      .pop_valid_i  (pop_valid_i),
      .pop_class_i  (pop_class_i),
      .pop_done_o   (pop_done_o),
      .pop_ptr_o    (pop_ptr_o),
      .free_valid_i (free_valid_i),
      .free_ready_o (free_ready_o),
      .free_i       (free_i),
      .acct_partition_i('0),
      .acct_class_i('0),
      .acct_write_valid_i(1'b0),
      .acct_write_cap_i(1'b0),
      .acct_write_value_i('0),
      .acct_write_done_o(acct_write_done_o),
      .acct_write_refused_o(acct_write_refused_o),
      .acct_reservation_o(acct_reservation_o),
      .acct_cap_o(acct_cap_o),
      .acct_used_o(acct_used_o),
      .class_free_o(class_free_o),
      .class_deferred_o(class_deferred_o)
  );

  logic [31:0] free_count[C];
  logic [31:0] deferred_count;
  logic [C-1:0][31:0] promised;
  logic [31:0] used[CFG.partitions][C];

  always_comb begin
    for (int unsigned c = 0; c < C; c++) begin
      free_count[c] = 32'(u_dut.free_q[c]);
      promised[c]   = 32'(u_dut.promised_q[c]);
      for (int unsigned p = 0; p < CFG.partitions; p++) begin
        used[p][c] = 32'(u_dut.u_accounts.used_q[p][c]);
      end
    end
    deferred_count = 32'(u_dut.stored_q) + 32'(u_dut.head_valid_q) + 32'(u_dut.read_inflight_q)
        + 32'(u_dut.rel_valid_q);
  end

  hem_alloc_check #(
      .CFG(CFG)
  ) u_check (
      .clk             (clk),
      .rst_n           (rst_n),
      .init_done_o     (init_done_o),
      .adm_valid_i     (adm_valid_i),
      .adm_i           (adm_i),
      .adm_done_o      (adm_done_o),
      .adm_rsp_o       (adm_rsp_o),
      .adm_release_i   (adm_release_i),
      .pop_valid_i     (pop_valid_i),
      .pop_class_i     (pop_class_i),
      .pop_done_o      (pop_done_o),
      .pop_ptr_o       (pop_ptr_o),
      .free_valid_i    (free_valid_i),
      .free_ready_o    (free_ready_o),
      .free_i          (free_i),
      .release_i       (u_dut.any_push),
      .release_class_i (u_dut.rel_class_q),
      .release_ptr_i   (u_dut.rel_ptr_q),
      .free_count_i    (free_count),
      .deferred_count_i(deferred_count),
      .borrowed_i      (u_dut.borrowed_q),
      .promised_i      (promised),
      .used_i          (used)
  );

  // RESET
  // The proof starts from this register's initial value, which holds the
  // reset for the first cycle only.
  // verilator lint_off PROCASSINIT
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end
  // verilator lint_on PROCASSINIT

  // ENVIRONMENT
  always_comb begin
    assume (rst_n == started_q);
    assume (u_check.rule_adm);
    for (int unsigned c = 0; c < C; c++) begin
      assume (ACTIVE[c] || adm_i.count[c] == '0);
    end
    assume (u_check.rule_pop);
    assume (u_check.rule_free);
  end

  // INVARIANTS
  // The words listed on each free list, in a pop on its way out and in the
  // deferred queue are in range, owned as listed and all different. The
  // checker's admission state matches the allocator's, and the margins of an
  // admission being checked bound the words it leaves. With the counts of
  // the checker they make the ownership rules inductive.
  localparam int unsigned NODE_PTR_W = CFG.ptr_w;
  localparam int unsigned DEFERRED_DEPTH = 32;
  localparam int unsigned QUEUE_IDX_W = $clog2(DEFERRED_DEPTH);
  localparam int unsigned RELEASE_DELAY = lookup_latency(CFG) + CFG.frame_len;
  localparam int unsigned STAMP_W = $clog2(RELEASE_DELAY + 1) + 3;
  localparam int unsigned ENTRY_W = CLASS_W + NODE_PTR_W + STAMP_W;
  localparam int unsigned LISTS = 2;
  localparam int unsigned QUEUE_SPOTS = DEFERRED_DEPTH + 3;  // memory, read, head, release

  function automatic int unsigned list_class(int unsigned list);
    return (list == 0) ? 0 : CLASS_OVF;
  endfunction

  if (INVARIANTS) begin : g_invariants
    logic [LISTS-1:0] list_ok;
    logic queue_ok;
    logic admission_ok;
    logic init_ok;
    logic [QUEUE_SPOTS-1:0] spot_live;
    logic [QUEUE_SPOTS-1:0][CLASS_W+NODE_PTR_W-1:0] spot_word;

    for (genvar list = 0; list < LISTS; list++) begin : g_list
      localparam int unsigned CLASS_ID = list_class(list);
      localparam int unsigned DEPTH = alloc_class_depth(CFG, CLASS_ID);
      localparam int unsigned SPOTS = DEPTH + 2;  // stack, pop read, pop answer

      logic [SPOTS-1:0] live;
      logic [SPOTS-1:0][NODE_PTR_W-1:0] word;

      always_comb begin
        for (int unsigned i = 0; i < DEPTH; i++) begin
          live[i] = 32'(i) < 32'(u_dut.u_lists.g_class[CLASS_ID].g_list.free_count_q);
          word[i] = u_dut.u_lists.g_class[CLASS_ID].g_list.u_stack.g_flops.mem[i];
        end
        // A pop reads its word from the slot just above the list's count.
        live[DEPTH] = u_dut.u_lists.pop_read_q && u_dut.u_lists.pop_class_q == CLASS_W'(CLASS_ID);
        word[DEPTH] = u_dut.u_lists.g_class[CLASS_ID].g_list.u_stack.g_flops.mem[
            u_dut.u_lists.g_class[CLASS_ID].g_list.free_count_q];
        live[DEPTH+1] = pop_done_o && u_check.pop_class_q[1] == CLASS_W'(CLASS_ID);
        word[DEPTH+1] = NODE_PTR_W'(pop_ptr_o);

        list_ok[list] = 32'(u_dut.u_lists.g_class[CLASS_ID].g_list.free_count_q) <= DEPTH
            && (!live[DEPTH] || 32'(u_dut.u_lists.g_class[CLASS_ID].g_list.free_count_q) < DEPTH)
            && (!live[DEPTH+1] || pop_ptr_o[PTR_W-1:NODE_PTR_W] == '0)
            && (!u_dut.init_q || 32'(u_dut.u_lists.g_class[CLASS_ID].g_list.free_count_q)
            == ((32'(u_dut.init_idx_q) < DEPTH) ? 32'(u_dut.init_idx_q) : DEPTH));
        for (int unsigned w = 0; w < DEPTH; w++) begin
          if (u_dut.init_q && (u_check.owner_q[CLASS_ID][w] != 2'd0
              || (live[w] && 32'(word[w]) != w))) begin
            list_ok[list] = 1'b0;
          end
        end
        for (int unsigned i = 0; i < SPOTS; i++) begin
          if (live[i] && (32'(word[i]) >= DEPTH
              || u_check.owner_q[CLASS_ID][word[i]] != 2'd0)) begin
            list_ok[list] = 1'b0;
          end
          for (int unsigned j = i + 1; j < SPOTS; j++) begin
            if (live[i] && live[j] && word[i] == word[j]) begin
              list_ok[list] = 1'b0;
            end
          end
        end
      end
    end

    always_comb begin
      for (int unsigned i = 0; i < DEFERRED_DEPTH; i++) begin
        logic [QUEUE_IDX_W-1:0] offset;
        logic [ENTRY_W-1:0] entry;
        offset = QUEUE_IDX_W'(i) - u_dut.u_deferred.rd_ptr_q;
        entry = u_dut.u_deferred.u_deferred_ram.g_flops.mem[i];
        spot_live[i] = 32'(offset) < 32'(u_dut.u_deferred.stored_q);
        spot_word[i] = entry[ENTRY_W-1:STAMP_W];
      end
      spot_live[DEFERRED_DEPTH] = u_dut.u_deferred.read_inflight_q;
      spot_word[DEFERRED_DEPTH] = u_dut.u_deferred.deferred_rdata[ENTRY_W-1:STAMP_W];
      spot_live[DEFERRED_DEPTH+1] = u_dut.u_deferred.head_valid_q;
      spot_word[DEFERRED_DEPTH+1] = u_dut.u_deferred.head_q[ENTRY_W-1:STAMP_W];
      spot_live[DEFERRED_DEPTH+2] = u_dut.rel_valid_q;
      spot_word[DEFERRED_DEPTH+2] = {u_dut.rel_class_q, u_dut.rel_ptr_q};

      queue_ok = u_dut.u_deferred.wr_ptr_q - u_dut.u_deferred.rd_ptr_q
          == QUEUE_IDX_W'(u_dut.u_deferred.stored_q)
          && 32'(u_dut.u_deferred.stored_q) < DEFERRED_DEPTH
          && !(u_dut.u_deferred.read_inflight_q && u_dut.u_deferred.head_valid_q);
      for (int unsigned i = 0; i < QUEUE_SPOTS; i++) begin
        logic [CLASS_W-1:0] class_id;
        logic [NODE_PTR_W-1:0] ptr;
        {class_id, ptr} = spot_word[i];
        if (spot_live[i] && (!(class_id inside {CLASS_W'(0), CLASS_W'(CLASS_OVF)})
            || 32'(ptr) >= alloc_class_depth(CFG, int'(class_id))
            || u_check.owner_q[class_id][ptr] != 2'd2)) begin
          queue_ok = 1'b0;
        end
        for (int unsigned j = i + 1; j < QUEUE_SPOTS; j++) begin
          if (spot_live[i] && spot_live[j] && spot_word[i] == spot_word[j]) begin
            queue_ok = 1'b0;
          end
        end
      end
    end

    // The checker takes an admission's outcome one cycle after the allocator.
    // Admission states 1 to 5 decide a request, 0 is idle and 6 to 8 apply
    // an account write.
    logic taken_now;

    assign taken_now = adm_done_o && adm_rsp_o.ok;

    always_comb begin
      admission_ok = u_check.pop_q == {pop_done_o, u_dut.u_lists.pop_read_q}
          && u_check.pop_class_q[0] == u_dut.u_lists.pop_class_q
          && u_check.adm_busy_q == (u_dut.u_admit.adm_pending_q || adm_done_o)
          && (u_dut.u_admit.admission_state_q inside {4'd0, 4'd6, 4'd7, 4'd8}
          || u_dut.u_admit.adm_pending_q)
          && (!adm_done_o || (u_dut.u_admit.admission_state_q == 4'd0
          && !u_dut.u_admit.adm_pending_q))
          && (!u_check.adm_busy_q || !u_check.promise_open
          || u_check.adm_i_q.partition == PART_W'(u_check.window_q))
          && (!u_check.adm_busy_q || int'(u_check.adm_i_q.partition) < CFG.partitions)
          && int'(u_dut.window_partition_q) < CFG.partitions
          && (!u_check.adm_busy_q || u_check.adm_i_q == u_dut.u_admit.admission_q)
          && (!taken_now || u_dut.window_partition_q == u_check.adm_i_q.partition)
          && (taken_now || !u_check.promise_open
          || u_dut.window_partition_q == PART_W'(u_check.window_q));
      for (int unsigned c = 0; c < C; c++) begin
        if (32'(u_dut.promised_q[c]) != 32'(u_check.promised_q[c])
            + (taken_now ? 32'(u_check.adm_i_q.count[c]) : 0)
            || 32'(u_dut.borrowed_q[c]) > alloc_class_reserve(CFG, c)
            || (!ACTIVE[c] && u_check.promised_q[c] != '0)
            || (u_check.adm_busy_q && (u_check.adm_i_q.shadow[c] > u_check.adm_i_q.count[c]
            || (!ACTIVE[c] && u_check.adm_i_q.count[c] != '0)))) begin
          admission_ok = 1'b0;
        end
      end
      for (int unsigned d = 0; d < 2; d++) begin
        if (u_check.pop_q[d] && !(u_check.pop_class_q[d] inside {CLASS_W'(0),
            CLASS_W'(CLASS_OVF)})) begin
          admission_ok = 1'b0;
        end
      end
    end

    // Between the snapshot and the answer nothing is popped, freed or given
    // back, and a returning word either adds to the free list or repays a
    // borrowed one. The registered margin is therefore a lower bound of the
    // slack above the floor that the admitted words will leave, and a class
    // that passes the verdict cannot leave it negative.
    logic [C-1:0] margin_ok;
    logic accounts_ok;

    always_comb begin
      logic judged;
      logic decided;
      judged  = u_dut.u_admit.admission_state_q inside {4'd3, 4'd4};
      decided = u_dut.u_admit.admission_state_q == 4'd4;
      for (int unsigned c = 0; c < C; c++) begin
        int signed words;
        int signed take;
        int signed slack;
        logic shadow_only;
        words = int'(u_dut.u_admit.admission_q.count[c]);
        take = int'(u_dut.u_admit.take_reserve_q[c]);
        shadow_only = u_dut.u_admit.admission_q.count[c] == u_dut.u_admit.admission_q.shadow[c];
        slack = int'(u_dut.free_q[c]) + int'(u_dut.borrowed_q[c]) + take
            - int'(u_dut.promised_q[c]) - words - int'(alloc_class_reserve(CFG, c));
        margin_ok[c] = !judged || (u_dut.u_admit.counted_q[c] == (words != 0)
            && u_dut.u_admit.shadow_only_q[c] == shadow_only
            && int'(u_dut.borrowed_q[c]) + take <= int'(alloc_class_reserve(CFG, c)) &&
            (shadow_only ? (int'(u_dut.u_admit.any_left_q[c]) < 0 || slack >= 0) :
             int'(u_dut.u_admit.room_left_q[c]) <= slack));
        if (decided && words != 0 && !u_dut.u_admit.verdict_q[c].delay
            && !u_dut.u_admit.verdict_q[c].no_space
            && (shadow_only ? int'(u_dut.u_admit.any_left_q[c]) < 0
            : int'(u_dut.u_admit.room_left_q[c]) < 0)) begin
          margin_ok[c] = 1'b0;
        end
      end
    end

    // The harness writes no account register, so no partition holds a
    // reservation and the other partitions keep no room back.
    always_comb begin
      accounts_ok = !(u_dut.u_admit.admission_state_q inside {4'd6, 4'd7, 4'd8});
      for (int unsigned c = 0; c < C; c++) begin
        if (u_dut.u_accounts.unused_total_o[c] != '0) begin
          accounts_ok = 1'b0;
        end
        for (int unsigned p = 0; p < CFG.partitions; p++) begin
          if (u_dut.u_accounts.reservation_q[p][c] != '0) begin
            accounts_ok = 1'b0;
          end
        end
      end
      for (int unsigned g = 0; g < (CFG.partitions + 3) / 4; g++) begin
        if (u_dut.u_accounts.unused_group_q[g] != '0) begin
          accounts_ok = 1'b0;
        end
      end
    end

    // Nothing is admitted, popped or deferred while the lists fill.
    always_comb begin
      init_ok = u_dut.init_q != u_dut.init_done_q;
      if (u_dut.init_q && (u_check.promise_open || u_check.pop_q != '0 || u_check.adm_busy_q
          || 32'(u_dut.init_idx_q) >= 32'(u_dut.INIT_LEN) || spot_live != '0
          || u_dut.promised_q != '0 || u_dut.borrowed_q != '0)) begin
        init_ok = 1'b0;
      end
      for (int unsigned p = 0; p < CFG.partitions; p++) begin
        for (int unsigned c = 0; c < C; c++) begin
          if (u_dut.init_q && u_dut.u_accounts.used_q[p][c] != '0) begin
            init_ok = 1'b0;
          end
        end
      end
    end

    // The checker's properties are sampled at the clock, so they are
    // asserted here in the same cycle as well, for the step to see them.
    logic checks_ok;

    assign checks_ok = u_check.pop_ok && u_check.release_ok && u_check.count_ok == '1
        && u_check.floor_ok == '1 && u_check.usage_ok == '1
        && (!init_done_o || deferred_count == 32'(u_check.deferred_words));

    always_comb begin
      if (rst_n) begin
        assert (checks_ok);
        assert (init_ok);
        assert (list_ok == '1);
        assert (queue_ok);
        assert (admission_ok);
        assert (margin_ok == '1);
        assert (accounts_ok);
      end
    end
  end

endmodule
