// Word ownership of the node allocator: free list, deferred free or tree, exactly one.
module hem_alloc_check
  import hem_pkg::*;
#(
    parameter hem_cfg_t CFG = HEM_CFG_PROOF,
    parameter int unsigned LIST_W = 32,  // free list length width
    localparam int unsigned C = NUM_CLASSES,
    localparam int unsigned P = CFG.partitions
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         init_done_o,
    input logic                         adm_valid_i,
    input hem_adm_req_t                 adm_i,
    input logic                         adm_done_o,
    // verilator lint_off UNUSEDSIGNAL
    input hem_adm_rsp_t                 adm_rsp_o,            // status not checked
    // verilator lint_on UNUSEDSIGNAL
    input logic                         adm_release_i,
    input logic                         pop_valid_i,
    input logic         [  CLASS_W-1:0] pop_class_i,
    input logic                         pop_done_o,
    input logic         [    PTR_W-1:0] pop_ptr_o,
    input logic                         free_valid_i,
    input logic                         free_ready_o,
    input hem_free_t                    free_i,
    // allocator internals
    input logic                         release_i,            // word enters its free list
    input logic         [  CLASS_W-1:0] release_class_i,
    input logic         [CFG.ptr_w-1:0] release_ptr_i,
    input logic         [   LIST_W-1:0] free_count_i    [C],
    input logic         [         31:0] deferred_count_i,     // queue, head and release stage
    input logic         [C-1:0][     1:0] borrowed_i,  // reserve words lent to shadow words
    input logic         [C-1:0][LIST_W-1:0] promised_i,
    input logic         [   LIST_W-1:0] used_i          [P][C]  // partition usage
);

  // CLASS GEOMETRY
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

  // Two words of every tree class are kept for shadow words.
  function automatic int unsigned class_reserve(int unsigned class_id);
    return (class_id != CLASS_OVF && class_depth(class_id) != 0) ? 2 : 0;
  endfunction

  function automatic int unsigned deepest();
    int unsigned most;
    most = 1;
    for (int unsigned c = 0; c < C; c++) begin
      if (class_depth(c) > most) begin
        most = class_depth(c);
      end
    end
    return most;
  endfunction

  localparam int unsigned WORDS = deepest();
  localparam int unsigned WORD_IDX_W = (WORDS > 1) ? $clog2(WORDS) : 1;
  localparam int unsigned CNT_W = $clog2(C * WORDS + 8);
  localparam int unsigned PART_IDX_W = (P > 1) ? $clog2(P) : 1;

  typedef enum logic [1:0] {
    OWN_FREE     = 2'd0,
    OWN_TREE     = 2'd1,
    OWN_DEFERRED = 2'd2
  } owner_e;

  typedef logic [WORD_IDX_W-1:0] word_t;
  typedef logic [CNT_W-1:0] cnt_t;
  typedef logic [PART_IDX_W-1:0] part_t;

  // SHADOW OWNERSHIP
  // Every word starts free once init is over.
  owner_e owner_q[C][WORDS];
  part_t holder_q[C][WORDS];  // partition of a tree word
  part_t window_q;  // partition of the last admission taken
  logic [1:0] pop_q;
  logic [1:0][CLASS_W-1:0] pop_class_q;
  part_t [1:0] pop_part_q;
  word_t pop_word;
  word_t free_word;
  word_t release_word;
  logic pop_in_range;

  assign pop_word = word_t'(pop_ptr_o);
  assign free_word = word_t'(free_i.ptr);
  assign release_word = word_t'(release_ptr_i);
  assign pop_in_range = 32'(pop_ptr_o) < class_depth(int'(pop_class_q[1]));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pop_q       <= '0;
      pop_class_q <= '0;
      pop_part_q  <= '0;
      for (int unsigned c = 0; c < C; c++) begin
        for (int unsigned w = 0; w < WORDS; w++) begin
          owner_q[c][w]  <= OWN_FREE;
          holder_q[c][w] <= '0;
        end
      end
    end else begin
      pop_q       <= {pop_q[0], pop_valid_i};
      pop_class_q <= {pop_class_q[0], pop_class_i};
      pop_part_q  <= {pop_part_q[0], window_q};
      if (pop_done_o) begin
        owner_q[pop_class_q[1]][pop_word]  <= OWN_TREE;
        holder_q[pop_class_q[1]][pop_word] <= pop_part_q[1];
      end
      if (free_valid_i && free_ready_o) begin
        owner_q[free_i.class_id][free_word] <= OWN_DEFERRED;
      end
      if (release_i) begin
        owner_q[release_class_i][release_word] <= OWN_FREE;
      end
    end
  end

  // COUNTS
  cnt_t free_words[C];
  cnt_t tree_words[C];
  cnt_t deferred_words;
  cnt_t in_flight[C];  // popped from the list, pointer not yet out

  always_comb begin
    deferred_words = '0;
    for (int unsigned c = 0; c < C; c++) begin
      free_words[c] = '0;
      tree_words[c] = '0;
      in_flight[c]  = '0;
      for (int unsigned w = 0; w < WORDS; w++) begin
        if (w < class_depth(c)) begin
          free_words[c]  = free_words[c] + cnt_t'(owner_q[c][w] == OWN_FREE);
          tree_words[c]  = tree_words[c] + cnt_t'(owner_q[c][w] == OWN_TREE);
          deferred_words = deferred_words + cnt_t'(owner_q[c][w] == OWN_DEFERRED);
        end
      end
      for (int unsigned d = 0; d < 2; d++) begin
        in_flight[c] = in_flight[c] + cnt_t'(pop_q[d] && pop_class_q[d] == CLASS_W'(c));
      end
    end
  end

  // ADMITTED WORDS
  hem_adm_req_t adm_i_q;
  logic adm_busy_q;
  cnt_t promised_q[C];
  logic promise_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adm_i_q    <= '0;
      adm_busy_q <= 1'b0;
      window_q   <= '0;
      for (int unsigned c = 0; c < C; c++) begin
        promised_q[c] <= '0;
      end
    end else begin
      if (adm_valid_i) begin
        adm_i_q    <= adm_i;
        adm_busy_q <= 1'b1;
      end else if (adm_done_o) begin
        adm_busy_q <= 1'b0;
      end
      if (adm_done_o && adm_rsp_o.ok) begin
        window_q <= part_t'(adm_i_q.partition);
      end
      for (int unsigned c = 0; c < C; c++) begin
        logic take;
        take = pop_valid_i && pop_class_i == CLASS_W'(c);
        if (adm_release_i) begin
          promised_q[c] <= '0;
        end else begin
          promised_q[c] <= promised_q[c]
              + ((adm_done_o && adm_rsp_o.ok) ? cnt_t'(adm_i_q.count[c]) : '0) - cnt_t'(take);
        end
      end
    end
  end

  always_comb begin
    promise_open = 1'b0;
    for (int unsigned c = 0; c < C; c++) begin
      promise_open |= promised_q[c] != '0;
    end
  end

  // PARTITION HOLDINGS
  // A partition holds its tree words, its words on the way out of a pop and,
  // while its admission is open, the words admitted and not yet popped.
  cnt_t held[P][C];

  always_comb begin
    for (int unsigned p = 0; p < P; p++) begin
      for (int unsigned c = 0; c < C; c++) begin
        held[p][c] = '0;
        for (int unsigned w = 0; w < WORDS; w++) begin
          if (w < class_depth(c)) begin
            held[p][c] = held[p][c] + cnt_t'(owner_q[c][w] == OWN_TREE
                && holder_q[c][w] == part_t'(p));
          end
        end
        for (int unsigned d = 0; d < 2; d++) begin
          held[p][c] = held[p][c] + cnt_t'(pop_q[d] && pop_class_q[d] == CLASS_W'(c)
              && pop_part_q[d] == part_t'(p));
        end
        if (window_q == part_t'(p)) begin
          held[p][c] = held[p][c] + promised_q[c];
        end
        if (adm_done_o && adm_rsp_o.ok && part_t'(adm_i_q.partition) == part_t'(p)) begin
          held[p][c] = held[p][c] + cnt_t'(adm_i_q.count[c]);
        end
      end
    end
  end

  // INPUT RULES
  // One admission at a time, no more shadow words than words, and another
  // partition's only once the words admitted before are popped or given
  // back. Pops only of admitted words and outside an admission, frees only of
  // words in the tree, by their partition.
  logic rule_adm;
  logic rule_pop;
  logic rule_free;

  always_comb begin
    rule_adm = (!adm_valid_i || (init_done_o && !adm_busy_q && int'(adm_i.partition) < P
        && (!promise_open || part_t'(adm_i.partition) == window_q)))
        && (!adm_release_i || !adm_busy_q);
    for (int unsigned c = 0; c < C; c++) begin
      if (adm_valid_i && adm_i.shadow[c] > adm_i.count[c]) begin
        rule_adm = 1'b0;
      end
    end
    rule_pop = !pop_valid_i || (int'(pop_class_i) < C && promised_q[pop_class_i] != '0
        && !adm_busy_q && !adm_valid_i && !adm_release_i);
    rule_free = !free_valid_i ||
        (int'(free_i.class_id) < C && 32'(free_i.ptr) < class_depth(int'(free_i.class_id)) &&
         int'(free_i.partition) < P && owner_q[free_i.class_id][free_word] == OWN_TREE
         && holder_q[free_i.class_id][free_word] == part_t'(free_i.partition));
  end

  // OWNERSHIP CHECKS
  logic pop_ok;
  logic release_ok;
  logic [C-1:0] count_ok;
  logic [C-1:0] floor_ok;
  logic [P-1:0][C-1:0] usage_ok;

  assign pop_ok = !pop_done_o || (pop_in_range && owner_q[pop_class_q[1]][pop_word] == OWN_FREE);
  assign release_ok = !release_i || (32'(release_ptr_i) < class_depth(
      int'(release_class_i)
  ) && owner_q[release_class_i][release_word] == OWN_DEFERRED);

  always_comb begin
    for (int unsigned c = 0; c < C; c++) begin
      count_ok[c] = !init_done_o || cnt_t'(free_count_i[c]) + in_flight[c] == free_words[c];
      floor_ok[c] = !init_done_o || 32'(free_count_i[c]) + 32'(borrowed_i[c])
          >= 32'(promised_i[c]) + class_reserve(c);
      for (int unsigned p = 0; p < P; p++) begin
        usage_ok[p][c] = !init_done_o || 32'(used_i[p][c]) == 32'(held[p][c]);
      end
    end
  end

  // ASSERTIONS
  // Each property is one clocked expression, so the formal tools read it too.
  assert property (@(posedge clk) !rst_n || rule_adm)
  else $error("hem_alloc_check: admission overlaps another or comes before init");

  assert property (@(posedge clk) !rst_n || rule_pop)
  else $error("hem_alloc_check: pop of class %0d without an admitted word", pop_class_i);

  assert property (@(posedge clk) !rst_n || rule_free)
  else
    $error(
        "hem_alloc_check: free of class %0d word %0d, which is not in the tree",
        free_i.class_id,
        free_i.ptr
    );

  // A popped word was on its free list only
  assert property (@(posedge clk) !rst_n || pop_ok)
  else
    $error(
        "hem_alloc_check: pop of class %0d word %0d, which is not free", pop_class_q[1], pop_ptr_o
    );

  // A released word was in deferred free only
  assert property (@(posedge clk) !rst_n || release_ok)
  else
    $error(
        "hem_alloc_check: release of class %0d word %0d, which is not deferred",
        release_class_i,
        release_ptr_i
    );

  // The free lists and the deferred queue hold exactly the shadow's words
  assert property (@(posedge clk) !rst_n || count_ok == '1)
  else $error("hem_alloc_check: free list length differs from its free words (%b)", count_ok);

  // The reserve is a floor on the free list, less the words lent to shadow words
  assert property (@(posedge clk) !rst_n || floor_ok == '1)
  else $error("hem_alloc_check: free list below its promise and reserve (%b)", floor_ok);

  // Every partition is charged exactly the words it holds
  assert property (@(posedge clk) !rst_n || usage_ok == '1)
  else $error("hem_alloc_check: partition usage differs from the words held (%b)", usage_ok);

  assert property (@(posedge clk) !rst_n || !init_done_o || deferred_count_i == 32'(deferred_words))
  else
    $error(
        "hem_alloc_check: deferred queue holds %0d words, %0d were freed",
        deferred_count_i,
        deferred_words
    );

  // COVER
  // A freed word is released to its free list within the proof depth.
  cover property (@(posedge clk) rst_n && release_i);

endmodule
