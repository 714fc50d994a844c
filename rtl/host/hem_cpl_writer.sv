// Completion buffers and completion ring writes over the AXI4 write channels.
module hem_cpl_writer
  import hem_pkg::*;
  import hem_ring_pkg::*;
#(
    parameter hem_cfg_t CFG = HEM_CFG_FULL,
    parameter int unsigned ID_W = 4,
    parameter int unsigned BUF_DEPTH = CFG.queue_depth,
    localparam int unsigned P = CFG.partitions
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    output logic                                     m_axi_awvalid,
    input  logic                                     m_axi_awready,
    output logic          [ID_W-1:0]                 m_axi_awid,
    output logic          [    63:0]                 m_axi_awaddr,
    output logic          [     7:0]                 m_axi_awlen,
    output logic          [     2:0]                 m_axi_awsize,
    output logic          [     1:0]                 m_axi_awburst,
    output logic          [     3:0]                 m_axi_awcache,
    output logic          [     2:0]                 m_axi_awprot,
    output logic                                     m_axi_wvalid,
    input  logic                                     m_axi_wready,
    output logic          [   127:0]                 m_axi_wdata,
    output logic          [    15:0]                 m_axi_wstrb,
    output logic                                     m_axi_wlast,
    input  logic                                     m_axi_bvalid,
    output logic                                     m_axi_bready,
    input  logic          [ID_W-1:0]                 m_axi_bid,
    input  logic          [     1:0]                 m_axi_bresp,
    input  hem_ring_cfg_t [   P-1:0]                 ring_cfg_i,
    input  logic          [   P-1:0]                 enable_rise_i,
    input  logic          [   P-1:0]                 hold_i,
    input  logic                                     cpl_valid_i,
    output logic                                     cpl_ready_o,
    input  hem_cpl_req_t                             cpl_i,
    output logic          [   P-1:0][RING_IDX_W-1:0] cpl_free_o,
    output logic          [   P-1:0][RING_IDX_W-1:0] cpl_prod_o,
    output logic          [   P-1:0]                 cpl_phase_o,
    output logic          [   P-1:0]                 cpl_event_o,
    output logic          [   P-1:0]                 write_error_o,
    output logic          [     1:0]                 write_error_resp_o
);

  localparam int unsigned PART_IDX_W = (P > 1) ? $clog2(P) : 1;
  localparam int unsigned BUF_IDX_W = (BUF_DEPTH > 1) ? $clog2(BUF_DEPTH) : 1;
  localparam int unsigned BUF_FILL_W = $clog2(BUF_DEPTH + 1);
  localparam int unsigned PAGE_CPLS = 4096 >> CPL_SHIFT;
  localparam int unsigned PAGE_IDX_W = $clog2(PAGE_CPLS);
  localparam int unsigned SPAN_W = RING_IDX_W + 1;
  localparam logic [2:0] SIZE_16B = 3'd4;
  localparam logic [1:0] BURST_INCR = 2'b01;

  typedef logic [BUF_IDX_W-1:0] slot_t;
  typedef logic [BUF_FILL_W-1:0] fill_t;

  typedef struct packed {
    hem_status_e         status;
    logic [COOKIE_W-1:0] cookie;
  } entry_t;

  // PORT OPEN
  logic open_q;

  hem_port_open u_open (
      .clk   (clk),
      .rst_n (rst_n),
      .open_o(open_q)
  );

  // COMPLETION BUFFERS
  // Each partition keeps its completions in order from the scheduler's
  // handover until their write is answered OKAY. The first sent_q entries
  // from the head are in writes still in flight.
  slot_t  [P-1:0] head_q;
  fill_t  [P-1:0] count_q;
  fill_t  [P-1:0] sent_q;
  logic   [P-1:0] buf_full;
  logic   [P-1:0] buf_push;
  entry_t         cpl_entry;
  entry_t         push_entry;
  entry_t [P-1:0] first_unsent;  // entry at head + sent, the next to write
  entry_t [P-1:0] stream_entry;  // entry at the slot of the burst's next beat
  slot_t          w_slot_q;

  assign cpl_entry.status = cpl_i.status;
  assign cpl_entry.cookie = cpl_i.cookie;

  // COMPLETION PORT
  // The ready is registered, so a completion can arrive for a partition
  // whose buffer is full. It waits in the skid slot, and the port stays
  // closed until the slot has drained into its buffer. The scheduler's
  // credits keep a place in the buffer for every command it starts, so
  // the slot holds a completion only when that rule is broken.
  logic                    ready_q;
  logic                    skid_valid_q;
  logic   [PART_IDX_W-1:0] skid_part_q;
  entry_t                  skid_entry_q;
  logic   [PART_IDX_W-1:0] cpl_part;
  logic                    cpl_take;
  logic                    skid_load;
  logic                    skid_drain;
  logic                    skid_valid_next;
  logic   [PART_IDX_W-1:0] skid_part_next;

  assign cpl_part        = PART_IDX_W'(cpl_i.partition);
  assign cpl_take        = cpl_valid_i && ready_q;
  assign skid_load       = cpl_take && buf_full[cpl_part];
  assign skid_drain      = skid_valid_q && !buf_full[skid_part_q];
  assign skid_valid_next = skid_load || (skid_valid_q && !skid_drain);
  assign skid_part_next  = skid_load ? cpl_part : skid_part_q;
  assign push_entry      = skid_valid_q ? skid_entry_q : cpl_entry;

  always_comb begin
    for (int unsigned p = 0; p < P; p++) begin
      buf_full[p] = count_q[p] == fill_t'(BUF_DEPTH);
      buf_push[p] = (cpl_take && !buf_full[p] && cpl_part == PART_IDX_W'(p))
          || (skid_drain && skid_part_q == PART_IDX_W'(p));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q      <= 1'b0;
      skid_valid_q <= 1'b0;
      skid_part_q  <= '0;
      skid_entry_q <= '0;
    end else begin
      ready_q      <= open_q && !skid_valid_next;
      skid_valid_q <= skid_valid_next;
      if (skid_load) begin
        skid_part_q  <= cpl_part;
        skid_entry_q <= cpl_entry;
      end
    end
  end

  assign cpl_ready_o = ready_q;

  // Storage is kept per partition, so no array reaches the size that
  // belongs behind a RAM wrapper.
  for (genvar p = 0; p < P; p++) begin : g_store
    entry_t [BUF_DEPTH-1:0] store_q;

    always_ff @(posedge clk) begin
      if (buf_push[p]) begin
        store_q[slot_t'(head_q[p]+slot_t'(count_q[p]))] <= push_entry;
      end
    end

    assign first_unsent[p] = store_q[slot_t'(head_q[p]+slot_t'(sent_q[p]))];
    assign stream_entry[p] = store_q[w_slot_q];
  end

  // RING SPACE
  // Every entry put on the bus since prod_q counts as produced, because the
  // host can see it and move CPL_CONS past prod_q before the response
  // returns. That holds after an error response too, since part of the
  // failed burst may have landed, so seen_q only drops as prod_q advances.
  logic  [P-1:0][ RING_IDX_W-1:0] prod_q;
  logic  [P-1:0]                  phase_q;
  fill_t [P-1:0]                  seen_q;
  logic  [P-1:0][ RING_IDX_W-1:0] cons_q;
  logic  [P-1:0][RING_LOG2_W-1:0] size_q;

  // CPL_CONS and the ring size are taken a cycle late to keep the register
  // port off the free count's path. Software only moves CPL_CONS forward
  // and changes the size only while the ring is disabled, so a late copy
  // can only understate the free places.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cons_q <= '0;
      size_q <= '0;
    end else begin
      for (int unsigned p = 0; p < P; p++) begin
        cons_q[p] <= ring_cfg_i[p].cpl_cons;
        size_q[p] <= ring_cfg_i[p].cpl_size_log2;
      end
    end
  end
  logic  [P-1:0][RING_IDX_W-1:0] write_index;
  logic  [P-1:0]                 write_phase;
  fill_t [P-1:0]                 burst_cpls;
  logic  [P-1:0]                 ring_space;

  always_comb begin
    for (int unsigned p = 0; p < P; p++) begin
      logic  [RING_IDX_W-1:0] mask;
      logic  [RING_IDX_W-1:0] used;
      logic  [RING_IDX_W-1:0] ring_free;
      logic  [    SPAN_W-1:0] ahead;
      logic  [    SPAN_W-1:0] to_wrap;
      logic  [  PAGE_IDX_W:0] to_page;
      fill_t                  unsent;
      mask = ring_mask(size_q[p]);
      used = (prod_q[p] + RING_IDX_W'(seen_q[p]) - cons_q[p]) & mask;
      ring_free = mask - used;
      ahead = SPAN_W'(prod_q[p]) + SPAN_W'(sent_q[p]);
      write_index[p] = RING_IDX_W'(ahead) & mask;
      write_phase[p] = phase_q[p] ^ (ahead > SPAN_W'(mask));
      to_wrap = SPAN_W'(mask - write_index[p]) + 1'b1;
      to_page = (PAGE_IDX_W + 1)'(PAGE_CPLS) - (PAGE_IDX_W + 1)'(write_index[p][PAGE_IDX_W-1:0]);
      unsent = count_q[p] - sent_q[p];

      burst_cpls[p] = unsent;
      if (SPAN_W'(burst_cpls[p]) > SPAN_W'(ring_free) + SPAN_W'(seen_q[p] - sent_q[p])) begin
        burst_cpls[p] = fill_t'(ring_free) + seen_q[p] - sent_q[p];
      end
      if (SPAN_W'(burst_cpls[p]) > to_wrap) begin
        burst_cpls[p] = fill_t'(to_wrap);
      end
      if ((PAGE_IDX_W + 1)'(burst_cpls[p]) > to_page) begin
        burst_cpls[p] = fill_t'(to_page);
      end
      ring_space[p] = ring_free != '0 || seen_q[p] != sent_q[p];
    end
  end

  // WRITE ARBITRATION
  // Every ready completion of the picked ring goes out in one burst on the
  // partition's own ID. A new burst waits for the data of the last one.
  logic  [         P-1:0] eligible;
  logic                   pick_valid;
  logic  [PART_IDX_W-1:0] pick;
  logic  [         P-1:0] pick_onehot;
  logic                   aw_valid_q;
  logic                   w_valid_q;
  logic                   w_last_q;
  logic                   issue;
  logic  [         P-1:0] write_error_q;
  logic  [         P-1:0] error_seen_q;
  fill_t [         P-1:0] stale_q;

  always_comb begin
    for (int unsigned p = 0; p < P; p++) begin
      eligible[p] = count_q[p] != sent_q[p] && ring_space[p] && !hold_i[p] && !write_error_q[p]
          && !error_seen_q[p] && stale_q[p] == '0 && !enable_rise_i[p];
    end
  end

  assign issue = pick_valid && (!aw_valid_q || m_axi_awready)
      && (!w_valid_q || (m_axi_wready && w_last_q));

  hem_rr_arb #(
      .N(P)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req_i  (eligible),
      .take_i (issue),
      .valid_o(pick_valid),
      .index_o(pick),
      .grant_o(pick_onehot)
  );

  // WRITE ADDRESS AND DATA
  logic     [           63:0] aw_addr_q;
  logic     [            7:0] aw_len_q;
  logic     [       ID_W-1:0] aw_id_q;
  hem_cpl_t                   w_data_q;
  logic     [ PART_IDX_W-1:0] w_part_q;
  fill_t                      w_left_q;
  logic                       w_phase_q;
  logic     [HOST_ADDR_W-1:0] pick_addr;
  slot_t                      pick_slot;
  logic                       w_next;

  assign pick_addr = ring_entry_addr(
      ring_cfg_i[pick].cpl_base, ring_cfg_i[pick].cpl_size_log2, write_index[pick], CPL_SHIFT
  );
  assign pick_slot = head_q[pick] + slot_t'(sent_q[pick]);
  assign w_next = w_valid_q && m_axi_wready && !w_last_q;

  function automatic hem_cpl_t cpl_word(entry_t entry, logic phase, logic [PART_IDX_W-1:0] part);
    hem_cpl_t word;
    word           = '0;
    word.phase     = phase;
    word.partition = 8'(part);
    word.status    = entry.status;
    word.cookie    = entry.cookie;
    return word;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_valid_q <= 1'b0;
      aw_addr_q  <= '0;
      aw_len_q   <= '0;
      aw_id_q    <= '0;
      w_valid_q  <= 1'b0;
      w_last_q   <= 1'b0;
      w_data_q   <= '0;
      w_part_q   <= '0;
      w_slot_q   <= '0;
      w_left_q   <= '0;
      w_phase_q  <= 1'b0;
    end else begin
      if (issue) begin
        aw_valid_q <= 1'b1;
        aw_addr_q  <= pick_addr;
        aw_len_q   <= 8'(burst_cpls[pick] - 1'b1);
        aw_id_q    <= ID_W'(pick);
      end else if (m_axi_awready) begin
        aw_valid_q <= 1'b0;
      end

      if (issue) begin
        w_valid_q <= 1'b1;
        w_last_q  <= burst_cpls[pick] == fill_t'(1);
        w_data_q  <= cpl_word(first_unsent[pick], write_phase[pick], pick);
        w_part_q  <= pick;
        w_slot_q  <= pick_slot + 1'b1;
        w_left_q  <= burst_cpls[pick] - 1'b1;
        w_phase_q <= write_phase[pick];
      end else if (w_next) begin
        w_last_q <= w_left_q == fill_t'(1);
        w_data_q <= cpl_word(stream_entry[w_part_q], w_phase_q, w_part_q);
        w_slot_q <= w_slot_q + 1'b1;
        w_left_q <= w_left_q - 1'b1;
      end else if (m_axi_wready) begin
        w_valid_q <= 1'b0;
      end
    end
  end

  assign m_axi_awvalid = aw_valid_q;
  assign m_axi_awaddr  = aw_addr_q;
  assign m_axi_awid    = aw_id_q;
  assign m_axi_awlen   = aw_len_q;
  assign m_axi_awsize  = SIZE_16B;
  assign m_axi_awburst = BURST_INCR;
  assign m_axi_awcache = '0;
  assign m_axi_awprot  = '0;
  assign m_axi_wvalid  = w_valid_q;
  assign m_axi_wdata   = w_data_q;
  assign m_axi_wstrb   = '1;
  assign m_axi_wlast   = w_last_q;

  // WRITE RESPONSES
  // Responses of one ID return in order, so each partition keeps the sizes
  // of its bursts in flight in a small FIFO.
  logic                   b_take;
  logic                   b_error;
  logic  [PART_IDX_W-1:0] b_part;
  logic  [         P-1:0] len_valid;
  fill_t [         P-1:0] len_head;
  logic  [           1:0] write_resp_q;

  assign m_axi_bready = open_q;
  assign b_take       = m_axi_bvalid && m_axi_bready;
  assign b_error      = m_axi_bresp[1];
  assign b_part       = PART_IDX_W'(m_axi_bid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_resp_q <= '0;
    end else if (b_take) begin
      write_resp_q <= m_axi_bresp;
    end
  end

  // PARTITION STATE
  // After an error response the partition's later responses move nothing,
  // so every entry from the failed burst on is written again, in order,
  // after RESTART. A write in flight when ENABLE is set again belongs to the
  // old ring and moves no index of the new one.
  logic [P-1:0]                 cpl_event_q;
  logic [P-1:0][RING_IDX_W-1:0] free_q;

  for (genvar p = 0; p < P; p++) begin : g_part
    logic                   done;
    logic                   lengths_full;
    logic                   written;
    logic                   issued;
    logic  [BUF_FILL_W-1:0] len_count;
    logic  [ BUF_DEPTH-1:0] len_slot_valid;
    fill_t [ BUF_DEPTH-1:0] len_slot;
    logic                   unused_len;
    logic  [RING_IDX_W-1:0] mask;
    logic  [RING_IDX_W-1:0] prod_next;
    logic  [RING_IDX_W-1:0] advanced;
    logic                   phase_next;
    fill_t                  count_next;
    fill_t                  sent_next;
    fill_t                  seen_next;
    fill_t                  flight_next;

    assign done    = b_take && b_part == PART_IDX_W'(p);
    assign written = done && !b_error && !error_seen_q[p];
    assign issued  = issue && pick_onehot[p];
    assign mask    = ring_mask(size_q[p]);

    hem_fifo #(
        .T    (fill_t),
        .DEPTH(BUF_DEPTH)
    ) u_lengths (
        .clk         (clk),
        .rst_n       (rst_n),
        .push_i      (issued),
        .data_i      (burst_cpls[p]),
        .full_o      (lengths_full),
        .pop_i       (done),
        .valid_o     (len_valid[p]),
        .data_o      (len_head[p]),
        .count_o     (len_count),
        .slot_valid_o(len_slot_valid),
        .slot_data_o (len_slot)
    );

    assign unused_len = ^{len_slot_valid, len_slot, lengths_full};

    always_comb begin
      advanced    = (prod_q[p] + RING_IDX_W'(len_head[p])) & mask;
      prod_next   = prod_q[p];
      phase_next  = phase_q[p];
      count_next  = count_q[p] + fill_t'(buf_push[p]);
      sent_next   = sent_q[p];
      seen_next   = seen_q[p];
      flight_next = fill_t'(len_count) + fill_t'(issued) - fill_t'(done);
      if (issued) begin
        sent_next = sent_next + burst_cpls[p];
        if (sent_next > seen_next) begin
          seen_next = sent_next;
        end
      end
      if (done) begin
        sent_next = sent_next - len_head[p];
      end
      if (written) begin
        count_next = count_next - len_head[p];
      end
      if (done && (written || stale_q[p] != '0)) begin
        seen_next = seen_next - len_head[p];
      end
      if (enable_rise_i[p]) begin
        seen_next = sent_next;
      end
      if (enable_rise_i[p]) begin
        prod_next  = '0;
        phase_next = 1'b1;
      end else if (written && stale_q[p] == '0) begin
        prod_next = advanced;
        if (advanced == '0) begin
          phase_next = !phase_q[p];
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        head_q[p]        <= '0;
        count_q[p]       <= '0;
        sent_q[p]        <= '0;
        seen_q[p]        <= '0;
        prod_q[p]        <= '0;
        phase_q[p]       <= 1'b1;
        stale_q[p]       <= '0;
        error_seen_q[p]  <= 1'b0;
        cpl_event_q[p]   <= 1'b0;
        write_error_q[p] <= 1'b0;
      end else begin
        count_q[p]       <= count_next;
        sent_q[p]        <= sent_next;
        seen_q[p]        <= seen_next;
        prod_q[p]        <= prod_next;
        phase_q[p]       <= phase_next;
        cpl_event_q[p]   <= written;
        write_error_q[p] <= done && b_error;
        error_seen_q[p]  <= (error_seen_q[p] || (done && b_error)) && flight_next != '0;

        if (written) begin
          head_q[p] <= head_q[p] + slot_t'(len_head[p]);
        end

        if (enable_rise_i[p]) begin
          stale_q[p] <= flight_next;
        end else if (done && stale_q[p] != '0) begin
          stale_q[p] <= stale_q[p] - 1'b1;
        end
      end
    end

    // FREE PLACES
    // Registered from the next state, so the count drops in the cycle after
    // a completion is taken, as it would unregistered. A completion in the
    // skid slot counts as held. Only CPL_CONS and the ring size are a cycle
    // old, which can only understate the places.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        free_q[p] <= '0;
      end else begin
        logic                  in_skid;
        logic [RING_IDX_W-1:0] held;
        logic [RING_IDX_W-1:0] used;
        logic [RING_IDX_W-1:0] ring_free;
        logic [RING_IDX_W-1:0] unwritten;
        logic [RING_IDX_W-1:0] unclaimed;
        logic [RING_IDX_W-1:0] buffer_free;
        in_skid     = skid_valid_next && skid_part_next == PART_IDX_W'(p);
        held        = RING_IDX_W'(count_next) + RING_IDX_W'(in_skid);
        used        = (prod_next + RING_IDX_W'(seen_next) - cons_q[p]) & mask;
        ring_free   = mask - used;
        unwritten   = held - RING_IDX_W'(seen_next);
        unclaimed   = (ring_free > unwritten) ? ring_free - unwritten : '0;
        buffer_free = (held < RING_IDX_W'(BUF_DEPTH)) ? RING_IDX_W'(BUF_DEPTH) - held : '0;
        free_q[p] <= (unclaimed < buffer_free) ? unclaimed : buffer_free;
      end
    end
  end

  assign cpl_free_o         = free_q;
  assign cpl_prod_o         = prod_q;
  assign cpl_phase_o        = phase_q;
  assign cpl_event_o        = cpl_event_q;
  assign write_error_o      = write_error_q;
  assign write_error_resp_o = write_resp_q;

  logic unused_ok;
  assign unused_ok = ^{m_axi_bresp[0], len_valid, m_axi_bid};

  // ASSERTIONS
  // The reset in disable iff looks like a synchronous use of rst_n to lint.
  // verilator lint_off SYNCASYNCNET
`ifndef SYNTHESIS
  initial begin
    assert (ID_W >= PART_IDX_W)
    else $error("hem_cpl_writer: %0d ID bits cannot name %0d partitions", ID_W, P);
    assert ((BUF_DEPTH & (BUF_DEPTH - 1)) == 0 && BUF_DEPTH <= PAGE_CPLS)
    else $error("hem_cpl_writer: buffer depth %0d is not a power of two up to a page", BUF_DEPTH);
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      {m_axi_awaddr, m_axi_awlen, m_axi_awid}
  ))
  else $error("hem_cpl_writer: AW changed before awready");

  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      {m_axi_wdata, m_axi_wlast}
  ))
  else $error("hem_cpl_writer: W changed before wready");

  assert property (@(posedge clk) disable iff (!rst_n) b_take |-> 32'(m_axi_bid) < P)
  else $error("hem_cpl_writer: write ID %0d names no partition", m_axi_bid);

  assert property (@(posedge clk) disable iff (!rst_n) b_take |-> len_valid[b_part])
  else $error("hem_cpl_writer: write response for partition %0d without a write", b_part);

  assert property (@(posedge clk) disable iff (!rst_n) issue |-> burst_cpls[pick] != '0)
  else $error("hem_cpl_writer: empty write burst");

  assert property (@(posedge clk) disable iff (!rst_n) cpl_valid_i |-> 32'(cpl_i.partition) < P)
  else $error("hem_cpl_writer: completion for partition %0d out of range", cpl_i.partition);

  for (genvar p = 0; p < P; p++) begin : g_part_assert
    assert property (@(posedge clk) disable iff (!rst_n)
        sent_q[p] <= seen_q[p] && seen_q[p] <= count_q[p])
    else $error("hem_cpl_writer: partition %0d writes completions it does not hold", p);

    assert property (@(posedge clk) disable iff (!rst_n) (sent_q[p] == '0) == !len_valid[p])
    else $error("hem_cpl_writer: partition %0d burst sizes disagree with entries in flight", p);

    assert property (@(posedge clk) disable iff (!rst_n)
        cpl_valid_i && 32'(cpl_i.partition) == p && cpl_free_o[p] != '0 |-> cpl_ready_o)
    else $error("hem_cpl_writer: partition %0d refused a completion it had room for", p);

    assert property (@(posedge clk) disable iff (!rst_n) buf_push[p] |-> !buf_full[p])
    else $error("hem_cpl_writer: partition %0d pushed into a full buffer", p);
  end

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(buf_push))
  else $error("hem_cpl_writer: two completions pushed in one cycle");

  assert property (@(posedge clk) disable iff (!rst_n) skid_valid_q |-> !cpl_ready_o)
  else $error("hem_cpl_writer: completion port open with the skid slot taken");
`endif
  // verilator lint_on SYNCASYNCNET

endmodule
