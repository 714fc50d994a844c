// Partition accounts of the node allocator: reservations, caps and usage per class.
module hem_alloc_accounts
  import hem_pkg::*;
  import hem_alloc_pkg::*;
#(
    parameter hem_cfg_t CFG = HEM_CFG_FULL,
    parameter int unsigned COUNT_BITS = ALLOC_WORD_W,  // word count width
    localparam int unsigned C = NUM_CLASSES,
    localparam int unsigned SUM_W = COUNT_BITS + 1
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 charge_i,
    input  logic [ PART_W-1:0]                   charge_partition_i,
    input  logic [      C-1:0][       2:0]       charge_count_i,
    input  logic                                 refund_i,
    input  logic [ PART_W-1:0]                   refund_partition_i,
    input  logic [      C-1:0][COUNT_BITS-1:0]      refund_count_i,
    input  logic                                 credit_i,
    input  logic [ PART_W-1:0]                   credit_partition_i,
    input  logic [CLASS_W-1:0]                   credit_class_i,
    input  logic                                 set_i,
    input  logic                                 set_cap_i,
    input  logic [ PART_W-1:0]                   set_partition_i,
    input  logic [CLASS_W-1:0]                   set_class_i,
    input  logic [COUNT_BITS-1:0]                   set_value_i,
    input  logic [ PART_W-1:0]                   row_partition_i,
    output logic [      C-1:0][COUNT_BITS-1:0]      row_used_o,
    output logic [      C-1:0][COUNT_BITS-1:0]      row_reservation_o,
    output logic [      C-1:0][COUNT_BITS-1:0]      row_cap_o,
    output logic [      C-1:0][  SUM_W-1:0]      unused_total_o,
    output logic [      C-1:0][  SUM_W-1:0]      used_total_o,
    output logic                                 settled_o,
    input  logic [ PART_W-1:0]                   read_partition_i,
    input  logic [CLASS_W-1:0]                   read_class_i,
    output logic [COUNT_BITS-1:0]                   read_used_o,
    output logic [COUNT_BITS-1:0]                   read_reservation_o,
    output logic [COUNT_BITS-1:0]                   read_cap_o
);

  localparam int unsigned P = CFG.partitions;
  localparam int unsigned GROUPS = (P + 3) / 4;
  localparam int unsigned SETTLE = 3;  // cycles from an event to settled sums

  typedef logic [COUNT_BITS-1:0] count_t;
  typedef logic [SUM_W-1:0] sum_t;

  // TABLES
  count_t used_q       [P][C];
  count_t reservation_q[P][C];
  count_t cap_q        [P][C];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned p = 0; p < P; p++) begin
        for (int unsigned c = 0; c < C; c++) begin
          used_q[p][c]        <= '0;
          reservation_q[p][c] <= '0;
          cap_q[p][c]         <= count_t'(alloc_class_depth(CFG, c));
        end
      end
    end else begin
      for (int unsigned p = 0; p < P; p++) begin
        for (int unsigned c = 0; c < C; c++) begin
          count_t kept;  // usage after a charge
          count_t refunded;  // the same, less the refund
          count_t base;
          count_t flip;
          logic   refund_hit;
          logic   credit_hit;

          // The refund and the credit come from input ports late in the
          // cycle, so they only select among sums of registers.
          kept = used_q[p][c]
              + ((charge_i && charge_partition_i == PART_W'(p)) ? count_t'(charge_count_i[c]) : '0);
          refunded = kept - refund_count_i[c];
          refund_hit = refund_i && refund_partition_i == PART_W'(p);
          credit_hit = credit_i && credit_partition_i == PART_W'(p) && credit_class_i == CLASS_W'(c);
          base = refund_hit ? refunded : kept;
          flip = refund_hit ? count_t'(alloc_borrow_mask(ALLOC_WORD_W'(refunded))) :
              count_t'(alloc_borrow_mask(ALLOC_WORD_W'(kept)));
          used_q[p][c] <= credit_hit ? base ^ flip : base;

          if (set_i && set_partition_i == PART_W'(p) && set_class_i == CLASS_W'(c)) begin
            if (set_cap_i) begin
              cap_q[p][c] <= set_value_i;
            end else begin
              reservation_q[p][c] <= set_value_i;
            end
          end
        end
      end
    end
  end

  // ROW OF ONE PARTITION
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_used_o        <= '0;
      row_reservation_o <= '0;
      row_cap_o         <= '0;
    end else begin
      for (int unsigned c = 0; c < C; c++) begin
        row_used_o[c]        <= '0;
        row_reservation_o[c] <= '0;
        row_cap_o[c]         <= '0;
        for (int unsigned p = 0; p < P; p++) begin
          if (row_partition_i == PART_W'(p)) begin
            row_used_o[c]        <= used_q[p][c];
            row_reservation_o[c] <= reservation_q[p][c];
            row_cap_o[c]         <= cap_q[p][c];
          end
        end
      end
    end
  end

  // CLASS SUMS
  // Words held back for unused reservations and words charged, summed over
  // the partitions in two register stages.
  sum_t [GROUPS-1:0][C-1:0] unused_group_q;
  sum_t [GROUPS-1:0][C-1:0] used_group_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unused_group_q <= '0;
      used_group_q   <= '0;
      unused_total_o <= '0;
      used_total_o   <= '0;
    end else begin
      for (int unsigned g = 0; g < GROUPS; g++) begin
        for (int unsigned c = 0; c < C; c++) begin
          sum_t unused_sum;
          sum_t used_sum;
          unused_sum = '0;
          used_sum   = '0;
          for (int unsigned k = 0; k < 4; k++) begin
            if (4 * g + k < P) begin
              if (reservation_q[4*g+k][c] > used_q[4*g+k][c]) begin
                unused_sum = unused_sum + sum_t'(reservation_q[4*g+k][c] - used_q[4*g+k][c]);
              end
              used_sum = used_sum + sum_t'(used_q[4*g+k][c]);
            end
          end
          unused_group_q[g][c] <= unused_sum;
          used_group_q[g][c]   <= used_sum;
        end
      end
      for (int unsigned c = 0; c < C; c++) begin
        sum_t unused_sum;
        sum_t used_sum;
        unused_sum = '0;
        used_sum   = '0;
        for (int unsigned g = 0; g < GROUPS; g++) begin
          unused_sum = unused_sum + unused_group_q[g][c];
          used_sum   = used_sum + used_group_q[g][c];
        end
        unused_total_o[c] <= unused_sum;
        used_total_o[c]   <= used_sum;
      end
    end
  end

  // SETTLE COUNT
  logic [1:0] settle_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_q <= 2'(SETTLE);
    end else if (charge_i || refund_i || credit_i || set_i) begin
      settle_q <= 2'(SETTLE);
    end else if (settle_q != '0) begin
      settle_q <= settle_q - 1'b1;
    end
  end

  assign settled_o = settle_q == '0 && !(charge_i || refund_i || credit_i || set_i);

  // HOST READ
  always_comb begin
    read_used_o        = '0;
    read_reservation_o = '0;
    read_cap_o         = '0;
    for (int unsigned p = 0; p < P; p++) begin
      for (int unsigned c = 0; c < C; c++) begin
        if (read_partition_i == PART_W'(p) && read_class_i == CLASS_W'(c)) begin
          read_used_o        = used_q[p][c];
          read_reservation_o = reservation_q[p][c];
          read_cap_o         = cap_q[p][c];
        end
      end
    end
  end

  // ASSERTIONS
  // The lint reads the reset in disable iff as a synchronous use of rst_n.
  // verilator lint_off SYNCASYNCNET
`ifndef SYNTHESIS
  localparam int unsigned PART_IDX_W = (P > 1) ? $clog2(P) : 1;

  initial begin
    assert (P <= (1 << PART_W))
    else $error("hem_alloc_accounts: too many partitions");
  end

  assert property (@(posedge clk) disable iff (!rst_n) !(charge_i && refund_i))
  else $error("hem_alloc_accounts: charge and refund in one cycle");

  assert property (@(posedge clk) disable iff (!rst_n)
      charge_i || refund_i || credit_i || set_i |=> !settled_o)
  else $error("hem_alloc_accounts: sums settled right after an event");

  assert property (@(posedge clk) disable iff (!rst_n)
      credit_i |-> int'(credit_partition_i) < P && int'(credit_class_i) < C && used_q[PART_IDX_W'(credit_partition_i)][credit_class_i] != '0)
  else
    $error(
        "hem_alloc_accounts: credit to partition %0d class %0d, which holds no word",
        credit_partition_i,
        credit_class_i
    );

  assert property (@(posedge clk) disable iff (!rst_n)
      set_i |-> int'(set_partition_i) < P && int'(set_class_i) < C)
  else $error("hem_alloc_accounts: account write outside the table");

  for (genvar c = 0; c < C; c++) begin : g_assert
    assert property (@(posedge clk) disable iff (!rst_n)
        refund_i && int'(refund_partition_i) < P |-> used_q[PART_IDX_W'(refund_partition_i)][c] >= refund_count_i[c])
    else $error("hem_alloc_accounts: refund of class %0d beyond its charge", c);
  end
`endif
  // verilator lint_on SYNCASYNCNET

endmodule
