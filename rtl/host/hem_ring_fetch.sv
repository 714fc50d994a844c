// Command fetch from the per-partition command rings into the command queues.
module hem_ring_fetch
  import hem_pkg::*;
  import hem_ring_pkg::*;
#(
    parameter hem_cfg_t CFG = HEM_CFG_FULL,
    parameter int unsigned ID_W = 4,
    localparam int unsigned P = CFG.partitions
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    output logic                                     m_axi_arvalid,
    input  logic                                     m_axi_arready,
    output logic          [ID_W-1:0]                 m_axi_arid,
    output logic          [    63:0]                 m_axi_araddr,
    output logic          [     7:0]                 m_axi_arlen,
    output logic          [     2:0]                 m_axi_arsize,
    output logic          [     1:0]                 m_axi_arburst,
    output logic          [     3:0]                 m_axi_arcache,
    output logic          [     2:0]                 m_axi_arprot,
    input  logic                                     m_axi_rvalid,
    output logic                                     m_axi_rready,
    input  logic          [ID_W-1:0]                 m_axi_rid,
    input  logic          [   127:0]                 m_axi_rdata,
    input  logic          [     1:0]                 m_axi_rresp,
    input  logic                                     m_axi_rlast,
    input  logic                                     init_done_i,
    input  hem_ring_cfg_t [   P-1:0]                 ring_cfg_i,
    input  logic          [   P-1:0]                 enable_rise_i,
    input  logic          [   P-1:0]                 stopped_i,
    output logic          [   P-1:0][RING_IDX_W-1:0] cmd_cons_o,
    output logic          [   P-1:0]                 read_error_o,
    output logic          [     1:0]                 read_error_resp_o,
    output logic          [   P-1:0]                 queue_push_o,
    output hem_cmd_t                                 queue_cmd_o,
    input  logic          [   P-1:0]                 queue_room_i
);

  localparam int unsigned PART_IDX_W = (P > 1) ? $clog2(P) : 1;
  localparam int unsigned BEAT_W = 128;
  localparam logic [7:0] CMD_BEATS_M1 = 8'd1;
  localparam logic [2:0] SIZE_16B = 3'd4;
  localparam logic [1:0] BURST_INCR = 2'b01;

  // PORT OPEN
  logic open_q;

  hem_port_open u_open (
      .clk   (clk),
      .rst_n (rst_n),
      .open_o(open_q)
  );

  // ELIGIBILITY
  // A partition has at most one command read outstanding, and it is not
  // asked again until its push has reached the queue. The queue's room flag
  // is then exact, so no fetch can overrun the queue.
  logic [         P-1:0][RING_IDX_W-1:0] cons_q;
  logic [         P-1:0]                 outstanding_q;
  logic [         P-1:0]                 push_q;
  logic [         P-1:0]                 drop_q;
  logic [         P-1:0]                 read_error_q;
  logic [         P-1:0]                 eligible;
  logic                                  pick_valid;
  logic [PART_IDX_W-1:0]                 pick;
  logic [         P-1:0]                 pick_onehot;
  logic                                  ar_free;
  logic                                  issue;

  always_comb begin
    for (int unsigned p = 0; p < P; p++) begin
      logic [RING_IDX_W-1:0] mask;
      mask = ring_mask(ring_cfg_i[p].cmd_size_log2);
      eligible[p] = init_done_i && ring_cfg_i[p].enable && !enable_rise_i[p] && !stopped_i[p]
          && !outstanding_q[p] && !push_q[p] && !read_error_q[p] && queue_room_i[p]
          && (((cons_q[p] ^ ring_cfg_i[p].cmd_prod) & mask) != '0);
    end
  end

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

  // READ ADDRESS
  logic                   ar_valid_q;
  logic [           63:0] ar_addr_q;
  logic [HOST_ADDR_W-1:0] pick_addr;

  assign ar_free = !ar_valid_q || m_axi_arready;
  assign issue = pick_valid && ar_free;

  assign pick_addr = ring_entry_addr(
      ring_cfg_i[pick].cmd_base, ring_cfg_i[pick].cmd_size_log2, cons_q[pick], CMD_SHIFT
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_valid_q <= 1'b0;
      ar_addr_q  <= '0;
    end else if (issue) begin
      ar_valid_q <= 1'b1;
      ar_addr_q  <= pick_addr;
    end else if (m_axi_arready) begin
      ar_valid_q <= 1'b0;
    end
  end

  assign m_axi_arvalid = ar_valid_q;
  assign m_axi_araddr  = ar_addr_q;
  assign m_axi_arid    = '0;
  assign m_axi_arlen   = CMD_BEATS_M1;
  assign m_axi_arsize  = SIZE_16B;
  assign m_axi_arburst = BURST_INCR;
  assign m_axi_arcache = '0;
  assign m_axi_arprot  = '0;

  // READ ORDER
  // One ID is used, so data returns in the order of the requests.
  logic                                   order_full;
  logic                                   order_valid;
  logic [ PART_IDX_W-1:0]                 order_part;
  logic [$clog2(P+1)-1:0]                 order_count;
  logic [          P-1:0]                 order_slot_valid;
  logic [          P-1:0][PART_IDX_W-1:0] order_slot_part;
  logic                                   beat_take;
  logic                                   last_take;

  assign m_axi_rready = open_q;
  assign beat_take    = m_axi_rvalid && m_axi_rready;
  assign last_take    = beat_take && m_axi_rlast;

  hem_fifo #(
      .T    (logic [PART_IDX_W-1:0]),
      .DEPTH(P)
  ) u_order (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_i      (issue),
      .data_i      (pick),
      .full_o      (order_full),
      .pop_i       (last_take),
      .valid_o     (order_valid),
      .data_o      (order_part),
      .count_o     (order_count),
      .slot_valid_o(order_slot_valid),
      .slot_data_o (order_slot_part)
  );

  // READ DATA
  logic                  second_beat_q;
  logic     [BEAT_W-1:0] first_beat_q;
  logic                  beat_error_q;
  logic     [       1:0] beat_resp_q;
  logic                  burst_error;
  logic     [       1:0] burst_resp;
  logic                  discard;
  hem_cmd_t              cmd_q;
  logic     [       1:0] read_resp_q;

  assign burst_error = beat_error_q || m_axi_rresp[1];
  assign burst_resp  = beat_error_q ? beat_resp_q : m_axi_rresp;
  assign discard     = drop_q[order_part] || enable_rise_i[order_part];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      second_beat_q <= 1'b0;
      beat_error_q  <= 1'b0;
      beat_resp_q   <= '0;
    end else if (last_take) begin
      second_beat_q <= 1'b0;
      beat_error_q  <= 1'b0;
      beat_resp_q   <= '0;
    end else if (beat_take) begin
      second_beat_q <= 1'b1;
      if (!beat_error_q && m_axi_rresp[1]) begin
        beat_error_q <= 1'b1;
        beat_resp_q  <= m_axi_rresp;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (beat_take && !m_axi_rlast) begin
      first_beat_q <= m_axi_rdata;
    end
    if (last_take) begin
      cmd_q <= hem_cmd_t'({m_axi_rdata, first_beat_q});
    end
  end

  // PARTITION STATE
  for (genvar p = 0; p < P; p++) begin : g_part
    logic done;

    assign done = last_take && order_part == PART_IDX_W'(p);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cons_q[p]        <= '0;
        outstanding_q[p] <= 1'b0;
        push_q[p]        <= 1'b0;
        drop_q[p]        <= 1'b0;
        read_error_q[p]  <= 1'b0;
      end else begin
        push_q[p]       <= done && !discard && !burst_error;
        read_error_q[p] <= done && !discard && burst_error;

        if (issue && pick_onehot[p]) begin
          outstanding_q[p] <= 1'b1;
        end else if (done) begin
          outstanding_q[p] <= 1'b0;
        end

        // Setting ENABLE discards a read still in flight from the old ring.
        if (enable_rise_i[p]) begin
          drop_q[p] <= outstanding_q[p] && !done;
        end else if (done) begin
          drop_q[p] <= 1'b0;
        end

        if (enable_rise_i[p]) begin
          cons_q[p] <= '0;
        end else if (done && !discard && !burst_error) begin
          cons_q[p] <= (cons_q[p] + 1'b1) & ring_mask(ring_cfg_i[p].cmd_size_log2);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_resp_q <= '0;
    end else if (last_take) begin
      read_resp_q <= burst_resp;
    end
  end

  assign cmd_cons_o        = cons_q;
  assign queue_push_o      = push_q;
  assign queue_cmd_o       = cmd_q;
  assign read_error_o      = read_error_q;
  assign read_error_resp_o = read_resp_q;

  logic unused_ok;
  assign unused_ok = ^{m_axi_rid, order_full, order_valid, second_beat_q, order_count, order_slot_valid, order_slot_part};

  // ASSERTIONS
  // The reset in disable iff looks like a synchronous use of rst_n to lint.
  // verilator lint_off SYNCASYNCNET
`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      m_axi_araddr
  ))
  else $error("hem_ring_fetch: AR changed before arready");

  assert property (@(posedge clk) disable iff (!rst_n) beat_take |-> order_valid)
  else $error("hem_ring_fetch: read data without a request");

  assert property (@(posedge clk) disable iff (!rst_n) beat_take |-> m_axi_rlast == second_beat_q)
  else $error("hem_ring_fetch: command burst is not two beats");

  assert property (@(posedge clk) disable iff (!rst_n) beat_take |-> m_axi_rid == '0)
  else $error("hem_ring_fetch: unexpected read ID");

  assert property (@(posedge clk) disable iff (!rst_n) issue |-> !order_full)
  else $error("hem_ring_fetch: read order list overflow");

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(push_q))
  else $error("hem_ring_fetch: two pushes in one cycle");

  assert property (@(posedge clk) disable iff (!rst_n) (push_q & ~queue_room_i) == '0)
  else $error("hem_ring_fetch: push to a full queue");

  assert property (@(posedge clk) disable iff (!rst_n) 32'($countones(
      outstanding_q
  )) == 32'(order_count))
  else $error("hem_ring_fetch: outstanding reads disagree with the order list");
`endif
  // verilator lint_on SYNCASYNCNET

endmodule
