// Command fetch from the per-partition command rings into the command queues.
module hem_ring_fetch
  import hem_pkg::*;
  import hem_ring_pkg::*;
#(
    parameter hem_cfg_t CFG = HEM_CFG_FULL,
    parameter int unsigned ID_W = 4,
    localparam int unsigned P = CFG.partitions,
    localparam int unsigned FILL_W = $clog2(CFG.queue_depth + 1)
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
    input  logic          [   P-1:0][    FILL_W-1:0] queue_count_i
);

  localparam int unsigned DEPTH = CFG.queue_depth;
  localparam int unsigned PART_IDX_W = (P > 1) ? $clog2(P) : 1;
  localparam int unsigned BEAT_W = 128;
  localparam int unsigned PAGE_CMDS = 4096 >> CMD_SHIFT;
  localparam int unsigned PAGE_IDX_W = $clog2(PAGE_CMDS);
  localparam int unsigned SPAN_W = RING_IDX_W + 1;  // commands up to a whole ring
  localparam logic [2:0] SIZE_16B = 3'd4;
  localparam logic [1:0] BURST_INCR = 2'b01;

  typedef logic [FILL_W-1:0] fill_t;

  // PORT OPEN
  logic open_q;

  hem_port_open u_open (
      .clk   (clk),
      .rst_n (rst_n),
      .open_o(open_q)
  );

  // ELIGIBILITY AND BURST SIZE
  // Room counts the commands already asked for, so a partition can have
  // several bursts in flight and the queue still never overruns.
  logic  [         P-1:0][RING_IDX_W-1:0] cons_q;
  fill_t [         P-1:0]                 asked_q;  // requested, not yet pushed or dropped
  logic  [         P-1:0]                 drop_q;
  logic  [         P-1:0]                 push_q;
  logic  [         P-1:0]                 read_error_q;
  logic  [         P-1:0][RING_IDX_W-1:0] next_index;
  fill_t [         P-1:0]                 burst_cmds;
  logic  [         P-1:0]                 eligible;
  logic                                   pick_valid;
  logic  [PART_IDX_W-1:0]                 pick;
  logic  [         P-1:0]                 pick_onehot;
  logic                                   issue;

  always_comb begin
    for (int unsigned p = 0; p < P; p++) begin
      logic [RING_IDX_W-1:0] mask;
      logic [RING_IDX_W-1:0] waiting;
      logic [    SPAN_W-1:0] to_wrap;
      logic [  PAGE_IDX_W:0] to_page;
      logic [    FILL_W-1:0] room;
      mask = ring_mask(ring_cfg_i[p].cmd_size_log2);
      next_index[p] = (cons_q[p] + RING_IDX_W'(asked_q[p])) & mask;
      waiting = (ring_cfg_i[p].cmd_prod - next_index[p]) & mask;
      to_wrap = SPAN_W'(mask - next_index[p]) + 1'b1;
      to_page = (PAGE_IDX_W + 1)'(PAGE_CMDS) - (PAGE_IDX_W + 1)'(next_index[p][PAGE_IDX_W-1:0]);
      room = fill_t'(DEPTH) - queue_count_i[p] - asked_q[p];

      burst_cmds[p] = room;
      if (RING_IDX_W'(burst_cmds[p]) > waiting) begin
        burst_cmds[p] = fill_t'(waiting);
      end
      if (SPAN_W'(burst_cmds[p]) > to_wrap) begin
        burst_cmds[p] = fill_t'(to_wrap);
      end
      if ((PAGE_IDX_W + 1)'(burst_cmds[p]) > to_page) begin
        burst_cmds[p] = fill_t'(to_page);
      end

      eligible[p] = init_done_i && ring_cfg_i[p].enable && !enable_rise_i[p] && !stopped_i[p]
          && !drop_q[p] && !read_error_q[p] && waiting != '0 && room != '0;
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
  logic [            7:0] ar_len_q;
  logic [       ID_W-1:0] ar_id_q;
  logic [HOST_ADDR_W-1:0] pick_addr;

  assign issue = pick_valid && (!ar_valid_q || m_axi_arready);

  assign pick_addr = ring_entry_addr(
      ring_cfg_i[pick].cmd_base, ring_cfg_i[pick].cmd_size_log2, next_index[pick], CMD_SHIFT
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_valid_q <= 1'b0;
      ar_addr_q  <= '0;
      ar_len_q   <= '0;
      ar_id_q    <= '0;
    end else if (issue) begin
      ar_valid_q <= 1'b1;
      ar_addr_q  <= pick_addr;
      ar_len_q   <= 8'({burst_cmds[pick], 1'b0} - 1'b1);
      ar_id_q    <= ID_W'(pick);
    end else if (m_axi_arready) begin
      ar_valid_q <= 1'b0;
    end
  end

  assign m_axi_arvalid = ar_valid_q;
  assign m_axi_araddr  = ar_addr_q;
  assign m_axi_arid    = ar_id_q;
  assign m_axi_arlen   = ar_len_q;
  assign m_axi_arsize  = SIZE_16B;
  assign m_axi_arburst = BURST_INCR;
  assign m_axi_arcache = '0;
  assign m_axi_arprot  = '0;

  // READ DATA
  // Bursts of one ID return in order, so each partition assembles its
  // commands from alternate beats of its own ID whatever the interleave.
  logic                      beat_take;
  logic     [PART_IDX_W-1:0] beat_part;
  logic                      beat_error;
  logic                      beat_discard;
  logic     [         P-1:0] second_q;
  logic     [    BEAT_W-1:0] first_beat_q [P];
  hem_cmd_t                  cmd_q;
  logic     [           1:0] read_resp_q;

  assign m_axi_rready = open_q;
  assign beat_take    = m_axi_rvalid && m_axi_rready;
  assign beat_part    = PART_IDX_W'(m_axi_rid);
  assign beat_error   = m_axi_rresp[1];
  assign beat_discard = drop_q[beat_part] || enable_rise_i[beat_part];

  always_ff @(posedge clk) begin
    if (beat_take && !second_q[beat_part]) begin
      first_beat_q[beat_part] <= m_axi_rdata;
    end
    if (beat_take && second_q[beat_part]) begin
      cmd_q <= hem_cmd_t'({m_axi_rdata, first_beat_q[beat_part]});
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_resp_q <= '0;
    end else if (beat_take && beat_error && !beat_discard) begin
      read_resp_q <= m_axi_rresp;
    end
  end

  // PARTITION STATE
  // The first beat in error ends the partition's fetch. Its command and
  // every later beat still owed are dropped, and their room comes back as
  // each command's second beat arrives.
  for (genvar p = 0; p < P; p++) begin : g_part
    logic  mine;
    logic  error_start;
    logic  pair_done;
    logic  pair_dropped;
    logic  retire;
    fill_t asked_next;

    assign mine         = beat_take && beat_part == PART_IDX_W'(p);
    assign error_start  = mine && beat_error && !beat_discard;
    assign pair_done    = mine && second_q[p] && !beat_discard && !beat_error;
    assign pair_dropped = mine && second_q[p] && (beat_discard || beat_error);
    assign retire       = push_q[p] || pair_dropped;

    always_comb begin
      asked_next = asked_q[p];
      if (issue && pick_onehot[p]) begin
        asked_next = asked_next + burst_cmds[p];
      end
      if (retire) begin
        asked_next = asked_next - 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cons_q[p]       <= '0;
        asked_q[p]      <= '0;
        second_q[p]     <= 1'b0;
        drop_q[p]       <= 1'b0;
        push_q[p]       <= 1'b0;
        read_error_q[p] <= 1'b0;
      end else begin
        asked_q[p]      <= asked_next;
        push_q[p]       <= pair_done;
        read_error_q[p] <= error_start;

        if (mine) begin
          second_q[p] <= !second_q[p];
        end

        // Setting ENABLE also drops whatever the old ring still owes.
        drop_q[p] <= (drop_q[p] || error_start || enable_rise_i[p]) && asked_next != '0;

        if (enable_rise_i[p]) begin
          cons_q[p] <= '0;
        end else if (push_q[p]) begin
          cons_q[p] <= (cons_q[p] + 1'b1) & ring_mask(ring_cfg_i[p].cmd_size_log2);
        end
      end
    end
  end

  assign cmd_cons_o        = cons_q;
  assign queue_push_o      = push_q;
  assign queue_cmd_o       = cmd_q;
  assign read_error_o      = read_error_q;
  assign read_error_resp_o = read_resp_q;

  logic unused_ok;
  assign unused_ok = ^{m_axi_rlast, m_axi_rresp[0], m_axi_rid};

  // ASSERTIONS
  // The reset in disable iff looks like a synchronous use of rst_n to lint.
  // verilator lint_off SYNCASYNCNET
`ifndef SYNTHESIS
  initial begin
    assert (ID_W >= PART_IDX_W)
    else $error("hem_ring_fetch: %0d ID bits cannot name %0d partitions", ID_W, P);
    assert (DEPTH <= PAGE_CMDS)
    else $error("hem_ring_fetch: queue depth %0d above one page of commands", DEPTH);
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      {m_axi_araddr, m_axi_arlen, m_axi_arid}
  ))
  else $error("hem_ring_fetch: AR changed before arready");

  assert property (@(posedge clk) disable iff (!rst_n) issue |-> burst_cmds[pick] != '0)
  else $error("hem_ring_fetch: empty burst");

  assert property (@(posedge clk) disable iff (!rst_n) beat_take |-> 32'(m_axi_rid) < P)
  else $error("hem_ring_fetch: read ID %0d names no partition", m_axi_rid);

  assert property (@(posedge clk) disable iff (!rst_n) beat_take |-> asked_q[beat_part] != '0)
  else $error("hem_ring_fetch: read data for partition %0d without a request", beat_part);

  assert property (@(posedge clk) disable iff (!rst_n)
      beat_take && m_axi_rlast |-> second_q[beat_part])
  else $error("hem_ring_fetch: burst of partition %0d ends inside a command", beat_part);

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(push_q))
  else $error("hem_ring_fetch: two pushes in one cycle");

  for (genvar p = 0; p < P; p++) begin : g_part_assert
    assert property (@(posedge clk) disable iff (!rst_n)
        32'(queue_count_i[p]) + 32'(asked_q[p]) <= DEPTH)
    else $error("hem_ring_fetch: partition %0d asked for more than its queue holds", p);

    assert property (@(posedge clk) disable iff (!rst_n) !(push_q[p] && g_part[p].pair_dropped))
    else $error("hem_ring_fetch: partition %0d retires two commands in one cycle", p);

    assert property (@(posedge clk) disable iff (!rst_n) drop_q[p] |-> asked_q[p] != '0)
    else $error("hem_ring_fetch: partition %0d drops with nothing owed", p);
  end
`endif
  // verilator lint_on SYNCASYNCNET

endmodule
