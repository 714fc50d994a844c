// Node allocator: free lists per class, admission and deferred free.
module hem_alloc
  import hem_pkg::*;
#(
    parameter hem_cfg_t CFG = HEM_CFG_FULL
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
    input  hem_free_t                  free_i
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
  localparam int unsigned PARTITION_IDX_W = (P > 1) ? $clog2(P) : 1;
  localparam int unsigned AVAILABLE_W = WORD_COUNT_W + 2;

  // DEFERRED FREE
  // A word handed over in cycle t is pushed on its free list in cycle
  // t + RELEASE_DELAY or later, when no lookup can still hold its address.
  localparam int unsigned RELEASE_DELAY = lookup_latency(CFG) + CFG.frame_len;
  localparam int unsigned STAMP_W = $clog2(RELEASE_DELAY + 1) + 3;
  localparam int unsigned DEFERRED_DEPTH = 32;
  localparam int unsigned DEFERRED_IDX_W = $clog2(DEFERRED_DEPTH);

  typedef logic [WORD_COUNT_W-1:0] count_t;
  typedef logic signed [AVAILABLE_W-1:0] available_t;
  typedef logic [NODE_PTR_W-1:0] ptr_t;
  typedef logic [STAMP_W-1:0] stamp_t;
  typedef logic [C-1:0][WORD_COUNT_W-1:0] usage_t;

  typedef struct packed {
    logic [CLASS_W-1:0] class_id;
    ptr_t               ptr;
    logic [PART_W-1:0]  partition;
    stamp_t             stamp;
  } deferred_t;

  localparam int unsigned DEFERRED_W = $bits(deferred_t);
  localparam int unsigned USAGE_W = $bits(usage_t);

  typedef enum logic [2:0] {
    ADMIT_IDLE       = 3'd0,
    ADMIT_WRITE_BACK = 3'd1,
    ADMIT_LOAD       = 3'd2,
    ADMIT_FILL       = 3'd3,
    ADMIT_DECIDE     = 3'd4
  } admission_state_e;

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

  // ADMISSION STATE
  admission_state_e admission_state_q;
  hem_adm_req_t admission_q;
  logic [C-1:0][WORD_COUNT_W-1:0] promised_q;
  count_t free_q[C];
  available_t [C-1:0] available_q;
  logic admission_ok;

  // Admission compares against the words left one cycle earlier. A pop in
  // that cycle takes a free and a promised word together and a release only
  // adds free words, so the old figure is never too high.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      available_q <= '0;
    end else begin
      for (int unsigned c = 0; c < C; c++) begin
        available_q[c] <= available_t'(free_q[c]) - available_t'(promised_q[c]) - available_t'(class_reserve(
            c));
      end
    end
  end

  always_comb begin
    admission_ok = init_done_q;
    for (int unsigned c = 0; c < C; c++) begin
      if (available_t'(admission_q.count[c]) > available_q[c]) begin
        admission_ok = 1'b0;
      end
    end
  end

  // USAGE CACHE
  // The usage word of the partition last admitted stays in flops, so pops
  // and its own releases count without a memory access. It is written back
  // when another partition is admitted.
  logic cache_valid_q;
  logic [PART_W-1:0] cache_part_q;
  usage_t cache_q;

  // USAGE MEMORY PORT
  logic rel_write_q;  // read-modify-write of a release, write half
  logic [CLASS_W-1:0] rel_write_class_q;
  logic [PART_W-1:0] rel_write_part_q;
  logic usage_en;
  logic usage_write;
  logic [PARTITION_IDX_W-1:0] usage_addr;
  usage_t usage_wdata;
  usage_t usage_rdata;
  logic [USAGE_W-1:0] usage_rdata_flat;
  logic admission_port;
  logic rel_read;

  // DEFERRED QUEUE AND RELEASE STAGE
  logic head_valid_q;
  deferred_t head_q;
  logic head_due;
  logic head_hit;
  logic dequeue;
  logic rel_valid_q;  // word between the queue and its free list
  logic [CLASS_W-1:0] rel_class_q;
  ptr_t rel_ptr_q;
  logic push_fire[C];
  logic any_push;

  assign admission_port = (admission_state_q == ADMIT_WRITE_BACK || admission_state_q == ADMIT_LOAD) && !rel_write_q;
  assign head_due = head_valid_q && (now_q - head_q.stamp) >= stamp_t'(RELEASE_DELAY);
  assign head_hit = cache_valid_q && cache_part_q == head_q.partition;
  assign dequeue = head_due && !rel_valid_q && !rel_write_q && !admission_port
      && admission_state_q != ADMIT_FILL && !init_q;
  assign rel_read = dequeue && !head_hit;

  always_comb begin
    usage_en    = 1'b0;
    usage_write = 1'b0;
    usage_addr  = '0;
    usage_wdata = '0;
    if (init_q) begin
      usage_en    = int'(init_idx_q) < P;
      usage_write = 1'b1;
      usage_addr  = PARTITION_IDX_W'(init_idx_q);
    end else if (rel_write_q) begin
      usage_en    = 1'b1;
      usage_write = 1'b1;
      usage_addr  = rel_write_part_q[PARTITION_IDX_W-1:0];
      for (int unsigned c = 0; c < C; c++) begin
        usage_wdata[c] = usage_rdata[c] - count_t'(rel_write_class_q == CLASS_W'(c));
      end
    end else if (admission_port) begin
      usage_en = 1'b1;
      usage_write = admission_state_q == ADMIT_WRITE_BACK;
      usage_addr  = (admission_state_q == ADMIT_WRITE_BACK) ? cache_part_q[PARTITION_IDX_W-1:0]
          : admission_q.partition[PARTITION_IDX_W-1:0];
      usage_wdata = cache_q;
    end else if (rel_read) begin
      usage_en   = 1'b1;
      usage_addr = head_q.partition[PARTITION_IDX_W-1:0];
    end
  end

  hem_ram_sp #(
      .WIDTH(USAGE_W),
      .DEPTH(P)
  ) u_usage_ram (
      .clk    (clk),
      .en_i   (usage_en),
      .write_i(usage_write),
      .addr_i (usage_addr),
      .wdata_i(USAGE_W'(usage_wdata)),
      .rdata_o(usage_rdata_flat)
  );

  assign usage_rdata = usage_t'(usage_rdata_flat);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_write_q       <= 1'b0;
      rel_write_class_q <= '0;
      rel_write_part_q  <= '0;
    end else begin
      rel_write_q       <= rel_read;
      rel_write_class_q <= head_q.class_id;
      rel_write_part_q  <= head_q.partition;
    end
  end

  // ADMISSION SEQUENCE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      admission_state_q <= ADMIT_IDLE;
      admission_q       <= '0;
      adm_done_o        <= 1'b0;
      adm_rsp_o         <= '0;
      cache_valid_q     <= 1'b0;
      cache_part_q      <= '0;
      cache_q           <= '0;
    end else begin
      adm_done_o <= 1'b0;
      case (admission_state_q)
        ADMIT_IDLE: begin
          if (adm_valid_i) begin
            admission_q <= adm_i;
            if (cache_valid_q && cache_part_q == adm_i.partition) begin
              admission_state_q <= ADMIT_DECIDE;
            end else if (cache_valid_q) begin
              admission_state_q <= ADMIT_WRITE_BACK;
            end else begin
              admission_state_q <= ADMIT_LOAD;
            end
          end
        end
        ADMIT_WRITE_BACK: begin
          if (admission_port) begin
            cache_valid_q <= 1'b0;
            admission_state_q <= ADMIT_LOAD;
          end
        end
        ADMIT_LOAD: begin
          if (admission_port) begin
            admission_state_q <= ADMIT_FILL;
          end
        end
        ADMIT_FILL: begin
          cache_valid_q <= 1'b1;
          cache_part_q <= admission_q.partition;
          admission_state_q <= ADMIT_DECIDE;
        end
        ADMIT_DECIDE: begin
          adm_done_o        <= 1'b1;
          adm_rsp_o.ok      <= admission_ok;
          adm_rsp_o.status  <= admission_ok ? ST_SUCCESS : ST_NO_SPACE;
          admission_state_q <= ADMIT_IDLE;
        end
        default: admission_state_q <= ADMIT_IDLE;
      endcase

      // usage counts of the cached partition
      for (int unsigned c = 0; c < C; c++) begin
        logic up;
        logic down;
        up   = pop_valid_i && pop_class_i == CLASS_W'(c);
        down = dequeue && head_hit && head_q.class_id == CLASS_W'(c);
        if (admission_state_q == ADMIT_FILL) begin
          cache_q[c] <= usage_rdata[c];
        end else if (up && !down) begin
          cache_q[c] <= cache_q[c] + 1'b1;
        end else if (down && !up) begin
          cache_q[c] <= cache_q[c] - 1'b1;
        end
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
        end else if (admission_state_q == ADMIT_DECIDE && admission_ok) begin
          promised_q[c] <= promised_q[c] + count_t'(admission_q.count[c]) - count_t'(take);
        end else if (take) begin
          promised_q[c] <= promised_q[c] - 1'b1;
        end
      end
    end
  end

  // DEFERRED QUEUE
  // Handovers always write. The head is read ahead into a register, and only
  // from slots written in an earlier cycle.
  logic [DEFERRED_IDX_W-1:0] wr_ptr_q;
  logic [DEFERRED_IDX_W-1:0] rd_ptr_q;
  logic [DEFERRED_IDX_W:0] stored_q;  // written and not yet read
  logic read_inflight_q;
  logic deferred_read;
  deferred_t deferred_wdata;
  deferred_t deferred_rdata;

  assign deferred_read = stored_q != '0 && !read_inflight_q && (!head_valid_q || dequeue);

  always_comb begin
    deferred_wdata.class_id  = free_i.class_id;
    deferred_wdata.ptr       = ptr_t'(free_i.ptr);
    deferred_wdata.partition = free_i.partition;
    deferred_wdata.stamp     = now_q;
  end

  hem_ram_1r1w #(
      .WIDTH(DEFERRED_W),
      .DEPTH(DEFERRED_DEPTH)
  ) u_deferred_ram (
      .clk      (clk),
      .rd_en_i  (deferred_read),
      .rd_addr_i(rd_ptr_q),
      .rd_data_o(deferred_rdata),
      .wr_en_i  (free_valid_i),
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
      if (free_valid_i) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (deferred_read) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      stored_q <= stored_q + (DEFERRED_IDX_W + 1)'(free_valid_i) - (DEFERRED_IDX_W + 1)'(deferred_read);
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

  // Partition bits above the usage table index are only checked below.
  logic unused_release_partition;
  assign unused_release_partition = ^{rel_write_part_q, admission_q.shadow};

  // ASSERTIONS
  // The lint reads the reset in disable iff as a synchronous use of rst_n.
  // verilator lint_off SYNCASYNCNET
`ifndef SYNTHESIS
  initial begin
    assert (NODE_PTR_W <= PTR_W && (1 << NODE_PTR_W) >= INIT_LEN)
    else $error("hem_alloc: pointer width %0d does not cover the deepest class", NODE_PTR_W);
    assert (P <= (1 << PART_W))
    else $error("hem_alloc: too many partitions");
  end

  assert property (@(posedge clk) disable iff (!rst_n) adm_valid_i |-> init_done_q)
  else $error("hem_alloc: admission before init done");

  assert property (@(posedge clk) disable iff (!rst_n) adm_valid_i |-> admission_state_q == ADMIT_IDLE)
  else $error("hem_alloc: admission while another is decided");

  assert property (@(posedge clk) disable iff (!rst_n) adm_release_i |-> admission_state_q == ADMIT_IDLE)
  else $error("hem_alloc: release while an admission is decided");

  assert property (@(posedge clk) disable iff (!rst_n)
      pop_valid_i |-> int'(pop_class_i) < C && promised_q[pop_class_i] != '0 && !adm_release_i)
  else $error("hem_alloc: pop of class %0d without an admitted word", pop_class_i);

  assert property (@(posedge clk) disable iff (!rst_n)
      pop_valid_i |-> cache_valid_q && admission_state_q == ADMIT_IDLE)
  else $error("hem_alloc: pop outside an admission");

  assert property (@(posedge clk) disable iff (!rst_n)
      free_valid_i |-> int'(free_i.class_id) < C && class_depth(
      int'(free_i.class_id)
  ) != 0 && int'(free_i.ptr) < class_depth(
      int'(free_i.class_id)
  ) && int'(free_i.partition) < P)
  else $error("hem_alloc: free of a word outside every class");

  assert property (@(posedge clk) disable iff (!rst_n)
      free_valid_i |-> int'(stored_q) + (head_valid_q ? 1 : 0) + (read_inflight_q ? 1 : 0) < DEFERRED_DEPTH)
  else $error("hem_alloc: deferred queue overflow");

  assert property (@(posedge clk) disable iff (!rst_n)
      head_valid_q |-> (now_q - head_q.stamp) < stamp_t'(2 ** STAMP_W - 2))
  else $error("hem_alloc: deferred head waited too long for its stamp");

  assert property (@(posedge clk) disable iff (!rst_n)
      rel_write_q |-> usage_rdata[rel_write_class_q] != '0)
  else
    $error(
        "hem_alloc: usage of partition %0d class %0d below zero",
        rel_write_part_q,
        rel_write_class_q
    );

  assert property (@(posedge clk) disable iff (!rst_n)
      dequeue && head_hit |-> cache_q[head_q.class_id] != '0)
  else $error("hem_alloc: cached usage of class %0d below zero", head_q.class_id);

  assert property (@(posedge clk) disable iff (!rst_n) init_done_q |=> init_done_q)
  else $error("hem_alloc: init done dropped");

  // OWNERSHIP
  // Every word of a class is on its free list, deferred, or in the tree from
  // its pop until its handover.
  count_t [C-1:0] tree_words;
  count_t [C-1:0] deferred_words;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tree_words     <= '0;
      deferred_words <= '0;
    end else begin
      for (int unsigned c = 0; c < C; c++) begin
        tree_words[c] <= tree_words[c] + count_t'(pop_valid_i && pop_class_i == CLASS_W'(c))
            - count_t'(free_valid_i && free_i.class_id == CLASS_W'(c));
        deferred_words[c] <= deferred_words[c]
            + count_t'(free_valid_i && free_i.class_id == CLASS_W'(c)) - count_t'(push_fire[c]);
      end
    end
  end

  for (genvar c = 0; c < C; c++) begin : g_assert
    assert property (@(posedge clk) disable iff (!rst_n)
        init_done_q |-> int'(free_q[c]) + int'(tree_words[c]) + int'(deferred_words[c])
        == class_depth(
        c
    ))
    else
      $error(
          "hem_alloc: class %0d holds %0d free, %0d tree and %0d deferred words",
          c,
          free_q[c],
          tree_words[c],
          deferred_words[c]
      );

    assert property (@(posedge clk) disable iff (!rst_n)
        init_done_q |-> int'(free_q[c]) >= int'(promised_q[c]) + class_reserve(
        c
    ))
    else $error("hem_alloc: class %0d free list below its promise and reserve", c);

    assert property (@(posedge clk) disable iff (!rst_n)
        free_valid_i && free_i.class_id == CLASS_W'(c) |-> tree_words[c] != '0)
    else $error("hem_alloc: free of class %0d with no word in the tree", c);
  end
`endif
  // verilator lint_on SYNCASYNCNET

endmodule
