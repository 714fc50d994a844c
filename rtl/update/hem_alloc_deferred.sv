// Deferred free of the node allocator: a stamped queue and its release stage.
module hem_alloc_deferred
  import hem_pkg::*;
#(
    parameter hem_cfg_t CFG = HEM_CFG_FULL,
    parameter int unsigned DEPTH = 32,  // queue entries
    localparam int unsigned IDX_W = $clog2(DEPTH),
    localparam int unsigned NODE_PTR_W = CFG.ptr_w
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  init_i,
    input  logic                  handover_valid_i,
    input  logic [   CLASS_W-1:0] handover_class_i,
    input  logic [NODE_PTR_W-1:0] handover_ptr_i,
    output logic [       IDX_W:0] stored_o,
    output logic                  head_valid_o,
    output logic                  read_inflight_o,
    output logic                  release_valid_o,
    output logic [   CLASS_W-1:0] release_class_o,
    output logic [NODE_PTR_W-1:0] release_ptr_o,
    input  logic                  release_taken_i
);

  // A word handed over in cycle t is pushed on its free list in cycle
  // t + RELEASE_DELAY or later, when no lookup can still hold its address.
  localparam int unsigned RELEASE_DELAY = lookup_latency(CFG) + CFG.frame_len;
  localparam int unsigned STAMP_W = $clog2(RELEASE_DELAY + 1) + 3;

  typedef logic [NODE_PTR_W-1:0] ptr_t;
  typedef logic [STAMP_W-1:0] stamp_t;

  typedef struct packed {
    logic [CLASS_W-1:0] class_id;
    ptr_t               ptr;
    stamp_t             stamp;
  } deferred_t;

  localparam int unsigned DEFERRED_W = $bits(deferred_t);

  // CYCLE STAMP
  stamp_t now_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q <= '0;
    end else begin
      now_q <= now_q + 1'b1;
    end
  end

  // HEAD
  logic head_valid_q;
  deferred_t head_q;
  logic head_due;
  logic dequeue;
  logic [IDX_W:0] stored_q;  // written and not yet read
  logic read_inflight_q;
  logic rel_valid_q;

  assign head_due = head_valid_q && (now_q - head_q.stamp) >= stamp_t'(RELEASE_DELAY);
  assign dequeue  = head_due && !rel_valid_q && !init_i;

  // QUEUE
  // Handovers always write. The head is read ahead into a register, and only
  // from slots written in an earlier cycle.
  logic [IDX_W-1:0] wr_ptr_q;
  logic [IDX_W-1:0] rd_ptr_q;
  logic deferred_read;
  deferred_t deferred_wdata;
  deferred_t deferred_rdata;

  assign deferred_read = stored_q != '0 && !read_inflight_q && (!head_valid_q || dequeue);

  always_comb begin
    deferred_wdata.class_id = handover_class_i;
    deferred_wdata.ptr      = handover_ptr_i;
    deferred_wdata.stamp    = now_q;
  end

  hem_ram_1r1w #(
      .WIDTH(DEFERRED_W),
      .DEPTH(DEPTH)
  ) u_deferred_ram (
      .clk      (clk),
      .rst_n    (rst_n),
      .rd_en_i  (deferred_read),
      .rd_addr_i(rd_ptr_q),
      .rd_data_o(deferred_rdata),
      .wr_en_i  (handover_valid_i),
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
      if (handover_valid_i) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (deferred_read) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      stored_q <= stored_q + (IDX_W + 1)'(handover_valid_i) - (IDX_W + 1)'(deferred_read);
      read_inflight_q <= deferred_read;
      if (read_inflight_q) begin
        head_valid_q <= 1'b1;
        head_q       <= deferred_rdata;
      end else if (dequeue) begin
        head_valid_q <= 1'b0;
      end
    end
  end

  assign stored_o        = stored_q;
  assign head_valid_o    = head_valid_q;
  assign read_inflight_o = read_inflight_q;

  // RELEASE STAGE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_valid_q     <= 1'b0;
      release_class_o <= '0;
      release_ptr_o   <= '0;
    end else if (dequeue) begin
      rel_valid_q     <= 1'b1;
      release_class_o <= head_q.class_id;
      release_ptr_o   <= head_q.ptr;
    end else if (release_taken_i) begin
      rel_valid_q <= 1'b0;
    end
  end

  assign release_valid_o = rel_valid_q;

  // ASSERTIONS
  // The lint reads the reset in disable iff as a synchronous use of rst_n.
  // verilator lint_off SYNCASYNCNET
`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n)
      handover_valid_i |-> int'(stored_q) + (head_valid_q ? 1 : 0) + (read_inflight_q ? 1 : 0)
      < DEPTH)
  else $error("hem_alloc_deferred: queue overflow");

  assert property (@(posedge clk) disable iff (!rst_n)
      head_valid_q |-> (now_q - head_q.stamp) < stamp_t'(2 ** STAMP_W - 2))
  else $error("hem_alloc_deferred: head waited too long for its stamp");

  assert property (@(posedge clk) disable iff (!rst_n) release_taken_i |-> rel_valid_q)
  else $error("hem_alloc_deferred: release taken with none waiting");
`endif
  // verilator lint_on SYNCASYNCNET

endmodule
