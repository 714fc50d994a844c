// Completion buffers and completion ring writes over the AXI4 write channels.
module hem_cpl_writer
  import hem_pkg::*;
  import hem_ring_pkg::*;
#(
    parameter hem_cfg_t CFG = HEM_CFG_FULL,
    parameter int unsigned ID_W = 4,
    parameter int unsigned BUF_DEPTH = 4,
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
  localparam int unsigned BUF_FILL_W = $clog2(BUF_DEPTH + 1);
  localparam logic [2:0] SIZE_16B = 3'd4;
  localparam logic [1:0] BURST_INCR = 2'b01;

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
  // Each partition keeps its completions in order until they are written, so
  // a write error on one ring holds only that partition's completions.
  logic   [P-1:0]                 buf_push;
  logic   [P-1:0]                 buf_full;
  logic   [P-1:0]                 buf_pop;
  logic   [P-1:0]                 buf_valid;
  entry_t [P-1:0]                 buf_head;
  logic   [P-1:0][BUF_FILL_W-1:0] buf_count;
  entry_t                         cpl_entry;

  assign cpl_entry.status = cpl_i.status;
  assign cpl_entry.cookie = cpl_i.cookie;
  assign cpl_ready_o      = open_q && !buf_full[PART_IDX_W'(cpl_i.partition)];

  for (genvar p = 0; p < P; p++) begin : g_buf
    logic [BUF_DEPTH-1:0] slot_valid;
    entry_t [BUF_DEPTH-1:0] slot_entry;
    logic unused_slots;

    assign unused_slots = ^{slot_valid, slot_entry};
    assign buf_push[p]  = cpl_valid_i && cpl_ready_o && cpl_i.partition == PART_W'(p);

    hem_fifo #(
        .T    (entry_t),
        .DEPTH(BUF_DEPTH)
    ) u_fifo (
        .clk         (clk),
        .rst_n       (rst_n),
        .push_i      (buf_push[p]),
        .data_i      (cpl_entry),
        .full_o      (buf_full[p]),
        .pop_i       (buf_pop[p]),
        .valid_o     (buf_valid[p]),
        .data_o      (buf_head[p]),
        .count_o     (buf_count[p]),
        .slot_valid_o(slot_valid),
        .slot_data_o (slot_entry)
    );
  end

  // RING SPACE
  // Free places are the ring's free entries not yet claimed by buffered
  // completions, and never more than the buffer can still take. The write in
  // flight is counted as produced because the host can see it, and move
  // CPL_CONS past prod_q, before its response returns.
  logic [P-1:0][RING_IDX_W-1:0] prod_q;
  logic [P-1:0]                 phase_q;
  logic [P-1:0]                 busy_q;
  logic [P-1:0]                 stale_q;
  logic [P-1:0]                 ring_room;

  always_comb begin
    for (int unsigned p = 0; p < P; p++) begin
      logic [RING_IDX_W-1:0] mask;
      logic [RING_IDX_W-1:0] used;
      logic [RING_IDX_W-1:0] ring_free;
      logic [RING_IDX_W-1:0] buffered;
      logic [RING_IDX_W-1:0] unwritten;
      logic [RING_IDX_W-1:0] unclaimed;
      logic [RING_IDX_W-1:0] buffer_free;
      mask          = ring_mask(ring_cfg_i[p].cpl_size_log2);
      used          = (prod_q[p] + RING_IDX_W'(busy_q[p]) - ring_cfg_i[p].cpl_cons) & mask;
      ring_free     = mask - used;
      buffered      = RING_IDX_W'(buf_count[p]);
      unwritten     = buffered - RING_IDX_W'(busy_q[p]);
      unclaimed     = (ring_free > unwritten) ? ring_free - unwritten : '0;
      buffer_free   = RING_IDX_W'(BUF_DEPTH) - buffered;
      cpl_free_o[p] = (unclaimed < buffer_free) ? unclaimed : buffer_free;
      ring_room[p]  = (((prod_q[p] + 1'b1) ^ ring_cfg_i[p].cpl_cons) & mask) != '0;
    end
  end

  // WRITE ARBITRATION
  logic [         P-1:0] eligible;
  logic                  pick_valid;
  logic [PART_IDX_W-1:0] pick;
  logic [         P-1:0] pick_onehot;
  logic                  aw_valid_q;
  logic                  w_valid_q;
  logic                  issue;
  logic [         P-1:0] write_error_q;

  assign eligible = buf_valid & ~busy_q & ~hold_i & ~write_error_q & ~enable_rise_i & ring_room;
  assign issue    = pick_valid && (!aw_valid_q || m_axi_awready) && (!w_valid_q || m_axi_wready);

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
  hem_cpl_t                   w_data_q;
  logic     [HOST_ADDR_W-1:0] pick_addr;
  hem_cpl_t                   pick_data;

  assign pick_addr = ring_entry_addr(
      ring_cfg_i[pick].cpl_base, ring_cfg_i[pick].cpl_size_log2, prod_q[pick], CPL_SHIFT
  );

  always_comb begin
    pick_data           = '0;
    pick_data.phase     = phase_q[pick];
    pick_data.partition = 8'(pick);
    pick_data.status    = buf_head[pick].status;
    pick_data.cookie    = buf_head[pick].cookie;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_valid_q <= 1'b0;
      aw_addr_q  <= '0;
      w_valid_q  <= 1'b0;
      w_data_q   <= '0;
    end else begin
      if (issue) begin
        aw_valid_q <= 1'b1;
        aw_addr_q  <= pick_addr;
      end else if (m_axi_awready) begin
        aw_valid_q <= 1'b0;
      end

      if (issue) begin
        w_valid_q <= 1'b1;
        w_data_q  <= pick_data;
      end else if (m_axi_wready) begin
        w_valid_q <= 1'b0;
      end
    end
  end

  assign m_axi_awvalid = aw_valid_q;
  assign m_axi_awaddr  = aw_addr_q;
  assign m_axi_awid    = '0;
  assign m_axi_awlen   = '0;
  assign m_axi_awsize  = SIZE_16B;
  assign m_axi_awburst = BURST_INCR;
  assign m_axi_awcache = '0;
  assign m_axi_awprot  = '0;
  assign m_axi_wvalid  = w_valid_q;
  assign m_axi_wdata   = w_data_q;
  assign m_axi_wstrb   = '1;
  assign m_axi_wlast   = 1'b1;

  // WRITE RESPONSE ORDER
  logic                                   order_full;
  logic                                   order_valid;
  logic [ PART_IDX_W-1:0]                 order_part;
  logic [$clog2(P+1)-1:0]                 order_count;
  logic [          P-1:0]                 order_slot_valid;
  logic [          P-1:0][PART_IDX_W-1:0] order_slot_part;
  logic                                   b_take;
  logic                                   b_error;

  assign m_axi_bready = open_q;
  assign b_take       = m_axi_bvalid && m_axi_bready;
  assign b_error      = m_axi_bresp[1];

  hem_fifo #(
      .T    (logic [PART_IDX_W-1:0]),
      .DEPTH(P)
  ) u_order (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_i      (issue),
      .data_i      (pick),
      .full_o      (order_full),
      .pop_i       (b_take),
      .valid_o     (order_valid),
      .data_o      (order_part),
      .count_o     (order_count),
      .slot_valid_o(order_slot_valid),
      .slot_data_o (order_slot_part)
  );

  // PARTITION STATE
  // A write in flight when ENABLE is set again belongs to the old ring. Its
  // response no longer moves CPL_PROD, which restarts at 0.
  logic [P-1:0] cpl_event_q;
  logic [  1:0] write_resp_q;

  for (genvar p = 0; p < P; p++) begin : g_part
    logic done;
    logic [RING_IDX_W-1:0] mask;

    assign done       = b_take && order_part == PART_IDX_W'(p);
    assign buf_pop[p] = done && !b_error;
    assign mask       = ring_mask(ring_cfg_i[p].cpl_size_log2);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        prod_q[p]        <= '0;
        phase_q[p]       <= 1'b1;
        busy_q[p]        <= 1'b0;
        stale_q[p]       <= 1'b0;
        cpl_event_q[p]   <= 1'b0;
        write_error_q[p] <= 1'b0;
      end else begin
        cpl_event_q[p]   <= done && !b_error;
        write_error_q[p] <= done && b_error;

        if (issue && pick_onehot[p]) begin
          busy_q[p] <= 1'b1;
        end else if (done) begin
          busy_q[p] <= 1'b0;
        end

        if (enable_rise_i[p]) begin
          prod_q[p]  <= '0;
          phase_q[p] <= 1'b1;
          stale_q[p] <= (busy_q[p] && !done);
        end else if (done) begin
          stale_q[p] <= 1'b0;
          if (!b_error && !stale_q[p]) begin
            prod_q[p] <= (prod_q[p] + 1'b1) & mask;
            if (((prod_q[p] + 1'b1) & mask) == '0) begin
              phase_q[p] <= !phase_q[p];
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_resp_q <= '0;
    end else if (b_take) begin
      write_resp_q <= m_axi_bresp;
    end
  end

  assign cpl_prod_o         = prod_q;
  assign cpl_phase_o        = phase_q;
  assign cpl_event_o        = cpl_event_q;
  assign write_error_o      = write_error_q;
  assign write_error_resp_o = write_resp_q;

  logic unused_ok;
  assign unused_ok = ^{m_axi_bid, order_full, order_valid, order_count, order_slot_valid, order_slot_part};

  // ASSERTIONS
  // The reset in disable iff looks like a synchronous use of rst_n to lint.
  // verilator lint_off SYNCASYNCNET
`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      m_axi_awaddr
  ))
  else $error("hem_cpl_writer: AW changed before awready");

  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      m_axi_wdata
  ))
  else $error("hem_cpl_writer: W changed before wready");

  assert property (@(posedge clk) disable iff (!rst_n) b_take |-> order_valid)
  else $error("hem_cpl_writer: write response without a write");

  assert property (@(posedge clk) disable iff (!rst_n) b_take |-> m_axi_bid == '0)
  else $error("hem_cpl_writer: unexpected write ID");

  assert property (@(posedge clk) disable iff (!rst_n) issue |-> !order_full)
  else $error("hem_cpl_writer: write order list overflow");

  assert property (@(posedge clk) disable iff (!rst_n) cpl_valid_i |-> 32'(cpl_i.partition) < P)
  else $error("hem_cpl_writer: completion for partition %0d out of range", cpl_i.partition);

  assert property (@(posedge clk) disable iff (!rst_n) 32'($countones(busy_q)) == 32'(order_count))
  else $error("hem_cpl_writer: writes in flight disagree with the order list");

  for (genvar p = 0; p < P; p++) begin : g_part_assert
    assert property (@(posedge clk) disable iff (!rst_n) busy_q[p] |-> buf_valid[p])
    else $error("hem_cpl_writer: partition %0d writes a completion it does not hold", p);

    assert property (@(posedge clk) disable iff (!rst_n)
        cpl_valid_i && 32'(cpl_i.partition) == p && cpl_free_o[p] != '0 |-> cpl_ready_o)
    else $error("hem_cpl_writer: partition %0d refused a completion it had room for", p);
  end
`endif
  // verilator lint_on SYNCASYNCNET

endmodule
