// Per-partition command queues between the ring fetcher and the scheduler.
module hem_cmd_queue
  import hem_pkg::*;
#(
    parameter hem_cfg_t CFG = HEM_CFG_FULL,
    localparam int unsigned P = CFG.partitions,
    localparam int unsigned FILL_W = $clog2(CFG.queue_depth + 1)
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic         [P-1:0]                      push_i,
    input  hem_cmd_t                                  push_cmd_i,
    output logic         [P-1:0][         FILL_W-1:0] count_o,
    output logic         [P-1:0]                      valid_o,
    output hem_cmd_t     [P-1:0]                      head_o,
    input  logic         [P-1:0]                      pop_i,
    output hem_vrf_use_t [P-1:0][CFG.queue_depth-1:0] vrf_use_o
);

  localparam int unsigned DEPTH = CFG.queue_depth;

  // QUEUES
  for (genvar p = 0; p < P; p++) begin : g_queue
    logic                  full;
    logic     [FILL_W-1:0] count;
    logic     [ DEPTH-1:0] slot_valid;
    hem_cmd_t [ DEPTH-1:0] slot_cmd;

    hem_fifo #(
        .T    (hem_cmd_t),
        .DEPTH(DEPTH)
    ) u_fifo (
        .clk         (clk),
        .rst_n       (rst_n),
        .push_i      (push_i[p]),
        .data_i      (push_cmd_i),
        .full_o      (full),
        .pop_i       (pop_i[p]),
        .valid_o     (valid_o[p]),
        .data_o      (head_o[p]),
        .count_o     (count),
        .slot_valid_o(slot_valid),
        .slot_data_o (slot_cmd)
    );

    assign count_o[p] = count;

    // The fetcher counts room itself, so only the assertions read the flag.
    logic unused_full;
    assign unused_full = full;

    // VRF LIST
    // Empty slots report VRF 0 so that no stale command data reaches the
    // map's compare.
    for (genvar slot = 0; slot < DEPTH; slot++) begin : g_slot
      assign vrf_use_o[p][slot].valid = slot_valid[slot];
      assign vrf_use_o[p][slot].vrf   = slot_valid[slot] ? slot_cmd[slot].vrf : '0;
    end
  end

  // ASSERTIONS
  // The reset in disable iff looks like a synchronous use of rst_n to lint.
  // verilator lint_off SYNCASYNCNET
`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(push_i))
  else $error("hem_cmd_queue: more than one push in a cycle");

  for (genvar p = 0; p < P; p++) begin : g_queue_assert
    assert property (@(posedge clk) disable iff (!rst_n) push_i[p] |-> !g_queue[p].full)
    else $error("hem_cmd_queue: push to full queue %0d", p);

    assert property (@(posedge clk) disable iff (!rst_n) pop_i[p] |-> valid_o[p])
    else $error("hem_cmd_queue: pop of empty queue %0d", p);

    assert property (@(posedge clk) disable iff (!rst_n) $countones(
        g_queue[p].slot_valid
    ) == 32'(g_queue[p].count))
    else $error("hem_cmd_queue: VRF list disagrees with count in queue %0d", p);
  end
`endif
  // verilator lint_on SYNCASYNCNET

endmodule
