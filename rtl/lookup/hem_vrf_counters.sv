// Hit, miss and error counts per VRF of one lane.
module hem_vrf_counters
  import hem_pkg::*;
#(
    parameter hem_cfg_t CFG = HEM_CFG_FULL,
    localparam int unsigned SLOT_W = $clog2(CFG.frame_len),
    localparam int unsigned CTR_W = CFG.counter_w
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic            [SLOT_W-1:0] slot_i,
    input  logic                         event_valid_i,
    input  hem_rsp_status_e              event_status_i,
    input  logic            [ VRF_W-1:0] event_vrf_i,
    input  logic                         host_valid_i,
    input  logic            [ VRF_W-1:0] host_vrf_i,
    input  logic                         host_clear_i,
    output logic                         host_done_o,
    output logic            [ CTR_W-1:0] hit_o,
    output logic            [ CTR_W-1:0] miss_o,
    output logic            [ CTR_W-1:0] error_o
);

  localparam int unsigned VRF_IDX_W = (CFG.vrfs > 1) ? $clog2(CFG.vrfs) : 1;
  localparam int unsigned LATENCY = lookup_latency(CFG);
  // No lookup is accepted in slot 0, so no response leaves in this slot.
  localparam logic [SLOT_W-1:0] BUBBLE_SLOT = SLOT_W'(LATENCY % CFG.frame_len);

  typedef struct packed {
    logic [CTR_W-1:0] error;
    logic [CTR_W-1:0] miss;
    logic [CTR_W-1:0] hit;
  } counts_t;

  localparam int unsigned WORD_W = $bits(counts_t);

  typedef enum logic [1:0] {
    KIND_NONE  = 2'd0,
    KIND_HIT   = 2'd1,
    KIND_MISS  = 2'd2,
    KIND_ERROR = 2'd3
  } kind_e;

  typedef struct packed {
    logic                 valid;  // writes the array in stage C
    logic                 clear;
    kind_e                kind;
    logic [VRF_IDX_W-1:0] vrf;
  } op_t;

  // INIT CLEAR
  // Every word is zeroed after reset, one per cycle. Init of the memories
  // takes longer, so no lookup arrives before this ends.
  logic                 zeroing_q;
  logic [VRF_IDX_W-1:0] zero_addr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zeroing_q   <= 1'b1;
      zero_addr_q <= '0;
    end else if (zeroing_q) begin
      zero_addr_q <= zero_addr_q + 1'b1;
      if (32'(zero_addr_q) == CFG.vrfs - 1) begin
        zeroing_q <= 1'b0;
      end
    end
  end

  // STAGE A
  // A host request takes the bubble, once, and is answered in stage D.
  logic host_busy_q;
  logic host_take;
  op_t  op_a;

  assign host_take = host_valid_i && !host_busy_q && !zeroing_q && slot_i == BUBBLE_SLOT;

  always_comb begin
    op_a = '0;
    if (host_take) begin
      op_a.valid = 32'(host_vrf_i) < CFG.vrfs;
      op_a.clear = host_clear_i;
      op_a.vrf   = host_vrf_i[VRF_IDX_W-1:0];
    end else if (event_valid_i && 32'(event_vrf_i) < CFG.vrfs) begin
      op_a.valid = 1'b1;
      op_a.vrf   = event_vrf_i[VRF_IDX_W-1:0];
      case (event_status_i)
        RSP_HIT, RSP_DEFAULT: op_a.kind = KIND_HIT;
        RSP_MISS:             op_a.kind = KIND_MISS;
        default:              op_a.kind = KIND_ERROR;
      endcase
    end
  end

  // STAGES B TO E
  op_t                     op_b_q;
  op_t                     op_c_q;
  logic                    valid_d_q;
  logic    [VRF_IDX_W-1:0] vrf_d_q;
  logic                    host_b_q;
  logic                    host_c_q;
  logic                    host_d_q;
  logic                    bypass_d_q;  // stage C takes the word of stage D
  logic                    bypass_e_q;  // stage C takes the word of stage E
  counts_t                 read_word;
  counts_t                 old_word;
  counts_t                 new_word;
  counts_t                 word_d_q;
  counts_t                 word_e_q;
  counts_t                 answer_q;

  // The update in stage C writes in the next cycle and the one in stage D
  // writes in the read cycle, which the array does not forward.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_b_q      <= '0;
      op_c_q      <= '0;
      valid_d_q   <= 1'b0;
      vrf_d_q     <= '0;
      host_b_q    <= 1'b0;
      host_c_q    <= 1'b0;
      host_d_q    <= 1'b0;
      bypass_d_q  <= 1'b0;
      bypass_e_q  <= 1'b0;
      host_busy_q <= 1'b0;
    end else begin
      op_b_q     <= op_a;
      op_c_q     <= op_b_q;
      valid_d_q  <= op_c_q.valid;
      vrf_d_q    <= op_c_q.vrf;
      host_b_q   <= host_take;
      host_c_q   <= host_b_q;
      host_d_q   <= host_c_q;
      bypass_d_q <= op_b_q.valid && op_c_q.valid && op_b_q.vrf == op_c_q.vrf;
      bypass_e_q <= op_b_q.valid && valid_d_q && op_b_q.vrf == vrf_d_q;
      if (host_take) begin
        host_busy_q <= 1'b1;
      end else if (host_d_q) begin
        host_busy_q <= 1'b0;
      end
    end
  end

  hem_ram_1r1w #(
      .WIDTH(WORD_W),
      .DEPTH(CFG.vrfs)
  ) u_counts (
      .clk      (clk),
      .rst_n    (rst_n),
      .rd_en_i  (op_a.valid),
      .rd_addr_i(op_a.vrf),
      .rd_data_o(read_word),
      .wr_en_i  (zeroing_q || op_c_q.valid),
      .wr_addr_i(zeroing_q ? zero_addr_q : op_c_q.vrf),
      .wr_data_i(zeroing_q ? '0 : new_word)
  );

  counts_t read_word_q;

  always_ff @(posedge clk) begin
    if (op_b_q.valid) begin
      read_word_q <= read_word;
    end
  end

  // STAGE C
  always_comb begin
    if (bypass_d_q) begin
      old_word = word_d_q;
    end else if (bypass_e_q) begin
      old_word = word_e_q;
    end else begin
      old_word = read_word_q;
    end

    new_word = old_word;
    case (op_c_q.kind)
      KIND_HIT:   new_word.hit = old_word.hit + 1'b1;
      KIND_MISS:  new_word.miss = old_word.miss + 1'b1;
      KIND_ERROR: new_word.error = old_word.error + 1'b1;
      default:    ;
    endcase
    if (op_c_q.clear) begin
      new_word = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (op_c_q.valid) begin
      word_d_q <= new_word;
    end
    if (valid_d_q) begin
      word_e_q <= word_d_q;
    end
  end

  // STAGE D
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answer_q <= '0;
    end else if (host_c_q) begin
      answer_q <= op_c_q.valid ? old_word : '0;
    end
  end

  assign host_done_o = host_d_q;
  assign hit_o       = answer_q.hit;
  assign miss_o      = answer_q.miss;
  assign error_o     = answer_q.error;

  // ASSERTIONS
  // The reset in disable iff looks like a synchronous use of rst_n to lint.
  // verilator lint_off SYNCASYNCNET
`ifndef SYNTHESIS
  initial begin
    assert (CFG.vrfs <= (1 << VRF_W))
    else $error("hem_vrf_counters: %0d VRFs exceed the VRF field", CFG.vrfs);
  end

  assert property (@(posedge clk) disable iff (!rst_n) slot_i == BUBBLE_SLOT |-> !event_valid_i)
  else $error("hem_vrf_counters: response in the bubble slot");

  assert property (@(posedge clk) disable iff (!rst_n) zeroing_q |-> !event_valid_i)
  else $error("hem_vrf_counters: response while the counts are zeroed");

  assert property (@(posedge clk) disable iff (!rst_n)
      host_valid_i && !host_done_o |=> host_valid_i && $stable(
      {host_vrf_i, host_clear_i}
  ))
  else $error("hem_vrf_counters: host request dropped or changed before its answer");

  assert property (@(posedge clk) disable iff (!rst_n) host_take |-> ##3 host_done_o)
  else $error("hem_vrf_counters: host answer missing");

`endif
  // verilator lint_on SYNCASYNCNET

endmodule
