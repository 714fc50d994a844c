// Partition account registers of the AXI4-Lite port.
module hem_host_acct_regs
  import hem_pkg::*;
  import hem_host_regs_pkg::*;
#(
    parameter int unsigned ACCT_W = ALLOC_WORD_W
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    write_i,
    input  logic                    request_i,             // reservation or cap write
    input  logic [GLOBAL_OFF_W-1:0] write_offset_i,
    input  logic [      WORD_W-1:0] wdata_i,
    input  logic [             3:0] wstrb_i,
    input  logic [GLOBAL_OFF_W-1:0] read_offset_i,
    output logic [      WORD_W-1:0] read_value_o,
    output logic                    answer_o,
    output logic [      PART_W-1:0] acct_partition_o,
    output logic [     CLASS_W-1:0] acct_class_o,
    output logic                    acct_write_valid_o,
    output logic                    acct_write_cap_o,
    output logic [      ACCT_W-1:0] acct_write_value_o,
    input  logic                    acct_write_done_i,
    input  logic                    acct_write_refused_i,
    input  logic [      ACCT_W-1:0] acct_reservation_i,
    input  logic [      ACCT_W-1:0] acct_cap_i,
    input  logic [      ACCT_W-1:0] acct_used_i,
    input  logic [      ACCT_W-1:0] class_free_i,
    input  logic [      ACCT_W-1:0] class_deferred_i
);

  // SELECT AND STATUS
  logic [ PART_W-1:0] acct_partition_q;
  logic [CLASS_W-1:0] acct_class_q;
  logic               acct_refused_q;
  logic [ WORD_W-1:0] select_word;
  logic [ WORD_W-1:0] select_new;
  logic               acct_answer;
  logic               select_write;

  always_comb begin
    select_word                          = '0;
    select_word[PART_W-1:0]              = acct_partition_q;
    select_word[ACCT_CLASS_LSB+:CLASS_W] = acct_class_q;
  end

  assign select_new = merge_bytes(select_word, wdata_i, wstrb_i);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acct_partition_q <= '0;
      acct_class_q     <= '0;
      acct_refused_q   <= 1'b0;
    end else begin
      if (select_write) begin
        acct_partition_q <= select_new[PART_W-1:0];
        acct_class_q     <= select_new[ACCT_CLASS_LSB+:CLASS_W];
      end
      if (acct_answer) begin
        acct_refused_q <= acct_write_refused_i;
      end
    end
  end

  // The allocator registers the select itself and its entry once more, so
  // it gets the select as written, and a read one cycle after the write's
  // response shows the new entry.
  assign select_write     = write_i && write_offset_i == REG_ACCT_SELECT;
  assign acct_partition_o = select_write ? select_new[PART_W-1:0] : acct_partition_q;
  assign acct_class_o     = select_write ? select_new[ACCT_CLASS_LSB+:CLASS_W] : acct_class_q;

  // WRITE REQUEST
  // The response to a reservation or cap write waits for the allocator's
  // answer, which may refuse it. Data bits above the field are dropped here,
  // as on every other register, because the allocator judges the whole value
  // it is given.
  logic              acct_wr_valid_q;
  logic              acct_wr_cap_q;
  logic [ACCT_W-1:0] acct_wr_value_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acct_wr_valid_q <= 1'b0;
      acct_wr_cap_q   <= 1'b0;
      acct_wr_value_q <= '0;
    end else if (request_i) begin
      acct_wr_valid_q <= 1'b1;
      acct_wr_cap_q <= write_offset_i == REG_ACCT_CAP;
      acct_wr_value_q <= ACCT_W'(merge_bytes(
          WORD_W'(write_offset_i == REG_ACCT_CAP ? acct_cap_i : acct_reservation_i),
          wdata_i,
          wstrb_i
      ));
    end else if (acct_write_done_i) begin
      acct_wr_valid_q <= 1'b0;
    end
  end

  assign acct_answer        = acct_wr_valid_q && acct_write_done_i;
  assign answer_o           = acct_answer;
  assign acct_write_valid_o = acct_wr_valid_q;
  assign acct_write_cap_o   = acct_wr_cap_q;
  assign acct_write_value_o = acct_wr_value_q;

  // READ
  always_comb begin
    case (read_offset_i)
      REG_ACCT_SELECT:      read_value_o = select_word;
      REG_ACCT_RESERVATION: read_value_o = WORD_W'(acct_reservation_i);
      REG_ACCT_CAP:         read_value_o = WORD_W'(acct_cap_i);
      REG_ACCT_USED:        read_value_o = WORD_W'(acct_used_i);
      REG_CLASS_FREE:       read_value_o = WORD_W'(class_free_i);
      REG_CLASS_DEFERRED:   read_value_o = WORD_W'(class_deferred_i);
      REG_ACCT_STATUS:      read_value_o = WORD_W'(acct_refused_q);
      default:              read_value_o = '0;
    endcase
  end

  logic unused_ok;
  assign unused_ok = ^{select_new[ACCT_CLASS_LSB-1:PART_W], select_new[WORD_W-1:ACCT_CLASS_LSB+CLASS_W]};

  // ASSERTIONS
  // The reset in disable iff looks like a synchronous use of rst_n to lint.
  // verilator lint_off SYNCASYNCNET
`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) request_i |-> !acct_wr_valid_q)
  else $error("hem_host_acct_regs: account write while another waits for its answer");

  // The byte merge of a reservation or cap write reads the allocator's
  // registered entry, which follows a select write two cycles later.
  assert property (@(posedge clk) disable iff (!rst_n) request_i |-> !$past(
      select_write, 1
  ) && !$past(
      select_write, 2
  ))
  else $error("hem_host_acct_regs: account write before the selected entry is read");

  assert property (@(posedge clk) disable iff (!rst_n)
      acct_write_valid_o && !acct_write_done_i |=> acct_write_valid_o && $stable(
      {acct_write_cap_o, acct_write_value_o, acct_partition_o, acct_class_o}
  ))
  else $error("hem_host_acct_regs: account write request not held");

  assert property (@(posedge clk) disable iff (!rst_n) acct_write_done_i |-> acct_write_valid_o)
  else $error("hem_host_acct_regs: account write answer without a request");
`endif
  // verilator lint_on SYNCASYNCNET

endmodule
