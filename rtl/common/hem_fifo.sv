// Small flop FIFO whose every slot is visible.
module hem_fifo #(
    parameter type T = logic [7:0],
    parameter int unsigned DEPTH = 4,
    localparam int unsigned IDX_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               push_i,
    input  T                   data_i,
    output logic               full_o,
    input  logic               pop_i,
    output logic               valid_o,
    output T                   data_o,
    output logic [COUNT_W-1:0] count_o,
    output logic [  DEPTH-1:0] slot_valid_o,
    output T     [  DEPTH-1:0] slot_data_o
);

  localparam logic [IDX_W-1:0] LAST = IDX_W'(DEPTH - 1);
  localparam logic [COUNT_W-1:0] FULL_COUNT = COUNT_W'(DEPTH);

  // POINTERS
  logic [  IDX_W-1:0] read_ptr_q;
  logic [  IDX_W-1:0] write_ptr_q;
  logic [COUNT_W-1:0] count_q;
  logic               do_push;
  logic               do_pop;

  assign do_push = push_i && !full_o;
  assign do_pop  = pop_i && valid_o;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_ptr_q  <= '0;
      write_ptr_q <= '0;
      count_q     <= '0;
    end else begin
      if (do_push) begin
        write_ptr_q <= (write_ptr_q == LAST) ? '0 : write_ptr_q + 1'b1;
      end
      if (do_pop) begin
        read_ptr_q <= (read_ptr_q == LAST) ? '0 : read_ptr_q + 1'b1;
      end
      if (do_push && !do_pop) begin
        count_q <= count_q + 1'b1;
      end else if (do_pop && !do_push) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  // STORAGE
  T [DEPTH-1:0] mem_q;

  always_ff @(posedge clk) begin
    if (do_push) begin
      mem_q[write_ptr_q] <= data_i;
    end
  end

  assign full_o  = (count_q == FULL_COUNT);
  assign valid_o = (count_q != '0);
  assign data_o  = mem_q[read_ptr_q];
  assign count_o = count_q;

  // SLOT VIEW
  always_comb begin
    for (int unsigned slot = 0; slot < DEPTH; slot++) begin
      logic [IDX_W:0] offset;
      if (IDX_W'(slot) >= read_ptr_q) begin
        offset = (IDX_W + 1)'(slot) - {1'b0, read_ptr_q};
      end else begin
        offset = (IDX_W + 1)'(slot + DEPTH) - {1'b0, read_ptr_q};
      end
      slot_valid_o[slot] = (COUNT_W + 1)'(offset) < (COUNT_W + 1)'(count_q);
    end
  end

  assign slot_data_o = mem_q;

  // ASSERTIONS
  // The reset in disable iff looks like a synchronous use of rst_n to lint.
  // verilator lint_off SYNCASYNCNET
`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) push_i |-> !full_o)
  else $error("hem_fifo: push while full");

  assert property (@(posedge clk) disable iff (!rst_n) pop_i |-> valid_o)
  else $error("hem_fifo: pop while empty");

  assert property (@(posedge clk) disable iff (!rst_n) count_q <= FULL_COUNT)
  else $error("hem_fifo: count %0d above depth", count_q);

  assert property (@(posedge clk) disable iff (!rst_n)
      (count_q == '0 || count_q == FULL_COUNT) |-> read_ptr_q == write_ptr_q)
  else $error("hem_fifo: pointers disagree with count");
`endif
  // verilator lint_on SYNCASYNCNET

endmodule
