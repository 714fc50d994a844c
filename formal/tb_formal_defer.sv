// Proof harness of deferred free with free handovers, lookups and free-list takes.
module tb_formal_defer
  import hem_pkg::*;
#(
    parameter hem_cfg_t CFG = HEM_CFG_PROOF,
    parameter int unsigned DEPTH = 32,  // as the allocator instantiates it
    parameter bit INVARIANTS = 1'b0,  // strengthening invariants for k-induction
    localparam int unsigned NODE_PTR_W = CFG.ptr_w,
    localparam int unsigned IDX_W = $clog2(DEPTH)
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  init_i,
    input logic                  handover_valid_i,
    input logic [   CLASS_W-1:0] handover_class_i,
    input logic [NODE_PTR_W-1:0] handover_ptr_i,
    input logic                  release_taken_i,
    input logic                  lookup_i,
    input logic                  track_pick_i,
    input logic [   CLASS_W-1:0] track_class_i,  // the word that may be tracked
    input logic [NODE_PTR_W-1:0] track_ptr_i
);

  logic [IDX_W:0] stored_o;
  logic head_valid_o;
  logic read_inflight_o;
  logic release_valid_o;
  logic [CLASS_W-1:0] release_class_o;
  logic [NODE_PTR_W-1:0] release_ptr_o;

  hem_alloc_deferred #(
      .CFG  (CFG),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .init_i          (init_i),
      .handover_valid_i(handover_valid_i),
      .handover_class_i(handover_class_i),
      .handover_ptr_i  (handover_ptr_i),
      .stored_o        (stored_o),
      .head_valid_o    (head_valid_o),
      .read_inflight_o (read_inflight_o),
      .release_valid_o (release_valid_o),
      .release_class_o (release_class_o),
      .release_ptr_o   (release_ptr_o),
      .release_taken_i (release_taken_i)
  );

  hem_defer_check #(
      .CFG(CFG)
  ) u_check (
      .clk             (clk),
      .rst_n           (rst_n),
      .lookup_i        (lookup_i),
      .track_pick_i    (track_pick_i),
      .handover_valid_i(handover_valid_i),
      .handover_class_i(handover_class_i),
      .handover_ptr_i  (handover_ptr_i),
      .give_valid_i    (release_valid_o && release_taken_i),
      .give_class_i    (release_class_o),
      .give_ptr_i      (release_ptr_o)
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
  // Handovers keep the room the allocator keeps, and a release is taken only
  // while one waits. One fixed word may be tracked, and it is handed over
  // only while no copy of it is deferred, because it is not in the tree
  // then.
  logic [CLASS_W-1:0] track_class_q;
  logic [NODE_PTR_W-1:0] track_ptr_q;
  logic track_handover;
  logic track_give;
  logic [IDX_W+1:0] track_copies_q;

  assign track_handover = handover_valid_i && handover_class_i == track_class_q
      && handover_ptr_i == track_ptr_q;
  assign track_give = release_valid_o && release_taken_i && release_class_o == track_class_q
      && release_ptr_o == track_ptr_q;

  always_ff @(posedge clk) begin
    track_class_q <= track_class_i;
    track_ptr_q   <= track_ptr_i;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_copies_q <= '0;
    end else begin
      track_copies_q <= track_copies_q + (IDX_W + 2)'(track_handover) - (IDX_W + 2)'(track_give);
    end
  end

  always_comb begin
    assume (rst_n == started_q);
    if (started_q) begin
      assume (track_class_i == track_class_q && track_ptr_i == track_ptr_q);
    end
    assume (!handover_valid_i
        || int'(stored_o) + int'(head_valid_o) + int'(read_inflight_o) < DEPTH - 1);
    assume (!release_taken_i || release_valid_o);
    assume (track_pick_i == track_handover);
    assume (!track_handover || track_copies_q == '0);
  end

  // INVARIANTS
  // Where the tracked word sits in the queue, its stamp, and the cycles
  // since its handover, which make the return rule inductive.
  localparam int unsigned RELEASE_DELAY = lookup_latency(CFG) + CFG.frame_len;
  localparam int unsigned STAMP_W = $clog2(RELEASE_DELAY + 1) + 3;
  localparam int unsigned AGE_W = $clog2(RELEASE_DELAY + 2);
  localparam int unsigned ENTRY_W = CLASS_W + NODE_PTR_W + STAMP_W;
  localparam int unsigned LATENCY = lookup_latency(CFG);
  localparam int unsigned LATENCY_W = LATENCY;  // old lookups, one bit per cycle

  typedef enum logic [2:0] {
    AT_NONE     = 3'd0,
    AT_RAM      = 3'd1,
    AT_READ     = 3'd2,
    AT_HEAD     = 3'd3,
    AT_RELEASE  = 3'd4
  } place_e;

  if (INVARIANTS) begin : g_invariants
    place_e place_q;
    logic [IDX_W-1:0] index_q;
    logic [STAMP_W-1:0] stamp_q;
    logic [AGE_W-1:0] age_q;
    logic [ENTRY_W-1:0] entry;
    logic [IDX_W-1:0] live;
    logic place_ok;
    logic age_ok;
    logic others_ok;

    assign entry = {track_class_q, track_ptr_q, stamp_q};
    assign live  = index_q - u_dut.rd_ptr_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        place_q <= AT_NONE;
        index_q <= '0;
        stamp_q <= '0;
        age_q   <= '0;
      end else begin
        if (track_handover) begin
          place_q <= AT_RAM;
          index_q <= u_dut.wr_ptr_q;
          stamp_q <= u_dut.now_q;
          age_q   <= AGE_W'(1);
        end else begin
          if (age_q != AGE_W'(RELEASE_DELAY + 1)) begin
            age_q <= age_q + 1'b1;
          end
          case (place_q)
            AT_RAM:     if (u_dut.deferred_read && u_dut.rd_ptr_q == index_q) place_q <= AT_READ;
            AT_READ:    place_q <= AT_HEAD;
            AT_HEAD:    if (u_dut.dequeue) place_q <= AT_RELEASE;
            AT_RELEASE: if (release_taken_i) place_q <= AT_NONE;
            default:    place_q <= AT_NONE;
          endcase
        end
      end
    end

    always_comb begin
      place_ok = 1'b1;
      case (place_q)
        AT_NONE: place_ok = track_copies_q == '0;
        AT_RAM:
        place_ok = track_copies_q == 1 && u_dut.u_deferred_ram.g_flops.mem[index_q] == entry
            && 32'(live) < 32'(u_dut.stored_q);
        AT_READ: place_ok = track_copies_q == 1 && u_dut.read_inflight_q
            && u_dut.deferred_rdata == entry;
        AT_HEAD: place_ok = track_copies_q == 1 && u_dut.head_valid_q && u_dut.head_q == entry;
        AT_RELEASE:
        place_ok = track_copies_q == 1 && release_valid_o && release_class_o == track_class_q
            && release_ptr_o == track_ptr_q && age_q == AGE_W'(RELEASE_DELAY + 1);
        default: place_ok = 1'b0;
      endcase
      age_ok = age_q <= AGE_W'(RELEASE_DELAY + 1) && (place_q == AT_NONE
          || age_q == AGE_W'(RELEASE_DELAY + 1)
          || (age_q != '0 && u_dut.now_q - stamp_q == STAMP_W'(age_q)));
      others_ok = u_check.tracking_q == (place_q != AT_NONE)
          && (!u_check.tracking_q || (u_check.class_q == track_class_q
          && u_check.ptr_q == track_ptr_q))
          && (place_q == AT_NONE || (age_q > AGE_W'(LATENCY) ? u_check.old_q == '0
          : (u_check.old_q & (((LATENCY_W + 1)'(1) << age_q) - 1'b1) >> 1) == '0));
      if (!(place_q == AT_RELEASE) && release_valid_o && release_class_o == track_class_q
          && release_ptr_o == track_ptr_q) begin
        others_ok = 1'b0;
      end
      if (!(place_q == AT_HEAD) && u_dut.head_valid_q
          && u_dut.head_q[ENTRY_W-1:STAMP_W] == {track_class_q, track_ptr_q}) begin
        others_ok = 1'b0;
      end
      if (!(place_q == AT_READ) && u_dut.read_inflight_q
          && u_dut.deferred_rdata[ENTRY_W-1:STAMP_W] == {track_class_q, track_ptr_q}) begin
        others_ok = 1'b0;
      end
      for (int unsigned i = 0; i < DEPTH; i++) begin
        logic [IDX_W-1:0] offset;
        offset = IDX_W'(i) - u_dut.rd_ptr_q;
        if (!(place_q == AT_RAM && index_q == IDX_W'(i)) && 32'(offset) < 32'(u_dut.stored_q)
            && u_dut.u_deferred_ram.g_flops.mem[i][ENTRY_W-1:STAMP_W]
            == {track_class_q, track_ptr_q}) begin
          others_ok = 1'b0;
        end
      end
    end

    always_comb begin
      if (rst_n) begin
        assert (place_ok);
        assert (age_ok);
        assert (others_ok);
        assert (32'(u_dut.stored_q) + 32'(u_dut.head_valid_q) + 32'(u_dut.read_inflight_q) < DEPTH);
        assert (u_dut.wr_ptr_q - u_dut.rd_ptr_q == IDX_W'(u_dut.stored_q));
      end
    end
  end

endmodule
