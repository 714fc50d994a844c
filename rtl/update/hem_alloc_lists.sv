// Free lists of the node allocator, one stack per class.
module hem_alloc_lists
  import hem_pkg::*;
  import hem_alloc_pkg::*;
#(
    parameter hem_cfg_t CFG = HEM_CFG_FULL,
    parameter int unsigned COUNT_BITS = ALLOC_WORD_W,  // word count width
    localparam int unsigned C = NUM_CLASSES,
    localparam int unsigned NODE_PTR_W = CFG.ptr_w
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  init_i,
    input  logic [COUNT_BITS-1:0]                 init_idx_i,
    input  logic                                  pop_valid_i,
    input  logic [   CLASS_W-1:0]                 pop_class_i,
    input  logic [         C-1:0]                 armed_i,          // classes with words promised
    output logic                                  pop_done_o,
    output logic [     PTR_W-1:0]                 pop_ptr_o,
    input  logic                                  release_valid_i,
    input  logic [   CLASS_W-1:0]                 release_class_i,
    input  logic [NODE_PTR_W-1:0]                 release_ptr_i,
    output logic [         C-1:0]                 push_o,
    output logic [         C-1:0][COUNT_BITS-1:0] free_count_o
);

  typedef logic [COUNT_BITS-1:0] count_t;
  typedef logic [NODE_PTR_W-1:0] ptr_t;

  // FREE LISTS
  // Each list is a stack in its own memory. A pop is counted in the cycle it
  // is asked for, and no input reaches a stack macro. Instead, every stack
  // whose class has words promised reads the word below its count in each
  // cycle without a push, so the word of a pop is at the macro output in the
  // next cycle, where it is registered. A word pushed in the cycle of a pop
  // of its class is the word popped and is taken from the push register,
  // because the port wrote it and read nothing. A release waits in the cycle
  // after a pop of its class.
  ptr_t stack_rdata[C];
  logic pop_read_q;
  logic [CLASS_W-1:0] pop_class_q;
  logic [C-1:0] pushed_q;
  ptr_t pushed_ptr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pop_read_q   <= 1'b0;
      pop_class_q  <= '0;
      pushed_q     <= '0;
      pushed_ptr_q <= '0;
    end else begin
      pop_read_q   <= pop_valid_i && !init_i;
      pop_class_q  <= pop_class_i;
      pushed_q     <= push_o;
      pushed_ptr_q <= release_ptr_i;
    end
  end

  for (genvar c = 0; c < C; c++) begin : g_class
    localparam int unsigned DEPTH = alloc_class_depth(CFG, c);

    if (DEPTH != 0) begin : g_list
      localparam int unsigned STACK_ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

      count_t free_count_q;
      count_t count_kept;  // count after the push of this cycle
      count_t count_popped;  // the same, less one pop
      count_t count_mask;
      logic pop_take;
      logic pop_fire;  // the stack answers a pop
      logic en;
      logic write;
      logic [STACK_ADDR_W-1:0] addr;
      ptr_t wdata;

      assign pop_take  = pop_valid_i && pop_class_i == CLASS_W'(c) && !init_i;
      assign pop_fire  = pop_read_q && pop_class_q == CLASS_W'(c);
      assign push_o[c] = release_valid_i && release_class_i == CLASS_W'(c) && !pop_fire && !init_i;

      always_comb begin
        en    = 1'b0;
        write = 1'b0;
        addr  = '0;
        wdata = '0;
        if (init_i) begin
          en    = int'(init_idx_i) < DEPTH;
          write = 1'b1;
          addr  = STACK_ADDR_W'(init_idx_i);
          wdata = ptr_t'(init_idx_i);
        end else if (push_o[c]) begin
          en    = 1'b1;
          write = 1'b1;
          addr  = STACK_ADDR_W'(free_count_q);
          wdata = release_ptr_i;
        end else if (armed_i[c] && free_count_q != '0) begin
          en   = 1'b1;
          addr = STACK_ADDR_W'(free_count_q - 1'b1);
        end
      end

      hem_ram_sp #(
          .WIDTH(NODE_PTR_W),
          .DEPTH(DEPTH)
      ) u_stack (
          .clk    (clk),
          .rst_n  (rst_n),
          .en_i   (en),
          .write_i(write),
          .addr_i (addr),
          .wdata_i(wdata),
          .rdata_o(stack_rdata[c])
      );

      // COUNT
      // Both counts come from registers, so the pop request only selects.
      assign count_mask   = count_t'(alloc_borrow_mask(ALLOC_WORD_W'(free_count_q)));
      assign count_kept   = push_o[c] ? free_count_q + 1'b1 : free_count_q;
      assign count_popped = push_o[c] ? free_count_q : free_count_q ^ count_mask;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          free_count_q <= '0;
        end else if (init_i) begin
          if (int'(init_idx_i) < DEPTH) begin
            free_count_q <= free_count_q + 1'b1;
          end
        end else if (pop_take) begin
          free_count_q <= count_popped;
        end else begin
          free_count_q <= count_kept;
        end
      end

      assign free_count_o[c] = free_count_q;
    end else begin : g_none
      // A class without a list is never popped.
      logic unused_armed;

      assign unused_armed    = armed_i[c];
      assign push_o[c]       = 1'b0;
      assign stack_rdata[c]  = '0;
      assign free_count_o[c] = '0;
    end
  end

  // POP ANSWER
  // The pointer leaves from a register.
  ptr_t popped;

  always_comb begin
    popped = '0;
    for (int unsigned c = 0; c < C; c++) begin
      if (pop_class_q == CLASS_W'(c)) begin
        popped = pushed_q[c] ? pushed_ptr_q : stack_rdata[c];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pop_done_o <= 1'b0;
      pop_ptr_o  <= '0;
    end else begin
      pop_done_o <= pop_read_q;
      pop_ptr_o  <= pop_read_q ? PTR_W'(popped) : '0;
    end
  end

  // ASSERTIONS
  // The lint reads the reset in disable iff as a synchronous use of rst_n.
  // verilator lint_off SYNCASYNCNET
`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid_i |-> int'(pop_class_i) < C
      && alloc_class_depth(
      CFG, int'(pop_class_i)
  ) != 0)
  else $error("hem_alloc_lists: pop of class %0d, which has no list", pop_class_i);

  for (genvar c = 0; c < C; c++) begin : g_assert
    assert property (@(posedge clk) disable iff (!rst_n)
        push_o[c] |-> int'(free_count_o[c]) < alloc_class_depth(
        CFG, c
    ))
    else $error("hem_alloc_lists: release into the full list of class %0d", c);

    assert property (@(posedge clk) disable iff (!rst_n)
        pop_valid_i && pop_class_i == CLASS_W'(c) && !init_i |-> free_count_o[c] != '0 || push_o[c])
    else $error("hem_alloc_lists: pop from the empty list of class %0d", c);

    assert property (@(posedge clk) disable iff (!rst_n)
        pop_valid_i && pop_class_i == CLASS_W'(c) && !init_i |-> armed_i[c])
    else $error("hem_alloc_lists: pop of class %0d, whose stack was not read", c);
  end
`endif
  // verilator lint_on SYNCASYNCNET

endmodule
