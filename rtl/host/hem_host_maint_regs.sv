// Scrubber, VRF counter and walk chunk registers of the AXI4-Lite port.
module hem_host_maint_regs
  import hem_pkg::*;
  import hem_host_regs_pkg::*;
#(
    parameter hem_cfg_t CFG = HEM_CFG_FULL,
    localparam int unsigned CTR_W = CFG.counter_w
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               write_i,
    input  logic                               ctr_request_i,          // snapshot or clear
    input  logic [GLOBAL_OFF_W-1:0]            write_offset_i,
    input  logic [      WORD_W-1:0]            wdata_i,
    input  logic [             3:0]            wstrb_i,
    input  logic [GLOBAL_OFF_W-1:0]            read_offset_i,
    output logic [      WORD_W-1:0]            read_value_o,
    output logic                               scrub_enable_o,
    output logic                               scrub_clear_o,
    input  logic [            31:0]            scrub_corrected_i,
    input  logic [            31:0]            scrub_uncorrectable_i,
    input  logic [            31:0]            scrub_lost_i,
    input  logic [            31:0]            scrub_dropped_i,
    input  logic [            31:0]            scrub_passes_i,
    input  logic [            31:0]            scrub_pass_frames_i,
    input  logic [            31:0]            scrub_log_i,
    output logic                               ctr_valid_o,
    output logic [       VRF_W-1:0]            ctr_vrf_o,
    output logic                               ctr_clear_o,
    output logic                               ctr_answer_o,
    input  logic [             1:0]            ctr_done_i,
    input  logic [             1:0][CTR_W-1:0] ctr_hit_i,
    input  logic [             1:0][CTR_W-1:0] ctr_miss_i,
    input  logic [             1:0][CTR_W-1:0] ctr_error_i,
    output logic [     CHUNK_W-1:0]            walk_chunk_o
);

  // SCRUBBER REGISTERS
  logic              scrub_enable_q;
  logic              scrub_clear_q;
  logic              scrub_ctrl_write;
  logic [WORD_W-1:0] scrub_read_value;

  assign scrub_ctrl_write = write_i && write_offset_i == REG_SCRUB_CTRL && wstrb_i[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_enable_q <= 1'b0;
      scrub_clear_q  <= 1'b0;
    end else begin
      scrub_clear_q <= scrub_ctrl_write && wdata_i[1];
      if (scrub_ctrl_write) begin
        scrub_enable_q <= wdata_i[0];
      end
    end
  end

  assign scrub_enable_o = scrub_enable_q;
  assign scrub_clear_o  = scrub_clear_q;

  always_comb begin
    case (read_offset_i)
      REG_SCRUB_CTRL:          scrub_read_value = WORD_W'(scrub_enable_q);
      REG_SCRUB_CORRECTED:     scrub_read_value = scrub_corrected_i;
      REG_SCRUB_UNCORRECTABLE: scrub_read_value = scrub_uncorrectable_i;
      REG_SCRUB_LOST:          scrub_read_value = scrub_lost_i;
      REG_SCRUB_DROPPED:       scrub_read_value = scrub_dropped_i;
      REG_SCRUB_PASSES:        scrub_read_value = scrub_passes_i;
      REG_SCRUB_PASS_FRAMES:   scrub_read_value = scrub_pass_frames_i;
      REG_SCRUB_LOG:           scrub_read_value = scrub_log_i;
      default:                 scrub_read_value = '0;
    endcase
  end

  // VRF COUNTER REGISTERS
  // A write of CTR_CTRL with SNAPSHOT or CLEAR asks both lanes for the counts
  // of CTR_VRF, and its write response waits for the answer.
  localparam int unsigned CTR_PAD_W = 2 * WORD_W;

  logic [ VRF_W-1:0] ctr_vrf_q;
  logic              ctr_valid_q;
  logic              ctr_clear_q;
  logic [ CTR_W-1:0] ctr_hit_q;
  logic [ CTR_W-1:0] ctr_miss_q;
  logic [ CTR_W-1:0] ctr_error_q;
  logic [WORD_W-1:0] ctr_vrf_new;
  logic              ctr_vrf_write;
  logic              ctr_answer;
  logic [WORD_W-1:0] ctr_read_value;

  assign ctr_answer = ctr_valid_q && ctr_done_i[0] && ctr_done_i[1];
  assign ctr_vrf_write = write_i && write_offset_i == REG_CTR_VRF;
  assign ctr_vrf_new = merge_bytes(WORD_W'(ctr_vrf_q), wdata_i, wstrb_i);

  // Counts of the two lanes wrap together, so their sum wraps the same way.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctr_vrf_q   <= '0;
      ctr_valid_q <= 1'b0;
      ctr_clear_q <= 1'b0;
      ctr_hit_q   <= '0;
      ctr_miss_q  <= '0;
      ctr_error_q <= '0;
    end else begin
      if (ctr_vrf_write) begin
        ctr_vrf_q <= ctr_vrf_new[VRF_W-1:0];
      end

      if (ctr_request_i) begin
        ctr_valid_q <= 1'b1;
        ctr_clear_q <= wdata_i[1];
      end else if (ctr_answer) begin
        ctr_valid_q <= 1'b0;
      end

      if (ctr_answer) begin
        ctr_hit_q   <= ctr_hit_i[0] + ctr_hit_i[1];
        ctr_miss_q  <= ctr_miss_i[0] + ctr_miss_i[1];
        ctr_error_q <= ctr_error_i[0] + ctr_error_i[1];
      end
    end
  end

  assign ctr_valid_o  = ctr_valid_q;
  assign ctr_vrf_o    = ctr_vrf_q;
  assign ctr_clear_o  = ctr_clear_q;
  assign ctr_answer_o = ctr_answer;

  always_comb begin
    logic [CTR_PAD_W-1:0] hit;
    logic [CTR_PAD_W-1:0] miss;
    logic [CTR_PAD_W-1:0] error;
    hit   = CTR_PAD_W'(ctr_hit_q);
    miss  = CTR_PAD_W'(ctr_miss_q);
    error = CTR_PAD_W'(ctr_error_q);
    case (read_offset_i)
      REG_CTR_VRF:      ctr_read_value = WORD_W'(ctr_vrf_q);
      REG_CTR_HIT_LO:   ctr_read_value = hit[WORD_W-1:0];
      REG_CTR_HIT_HI:   ctr_read_value = hit[CTR_PAD_W-1:WORD_W];
      REG_CTR_MISS_LO:  ctr_read_value = miss[WORD_W-1:0];
      REG_CTR_MISS_HI:  ctr_read_value = miss[CTR_PAD_W-1:WORD_W];
      REG_CTR_ERROR_LO: ctr_read_value = error[WORD_W-1:0];
      REG_CTR_ERROR_HI: ctr_read_value = error[CTR_PAD_W-1:WORD_W];
      default:          ctr_read_value = '0;
    endcase
  end

  // WALK CHUNK REGISTER
  // A chunk of zero frames would never end, so a stored zero acts as one.
  localparam logic [CHUNK_W-1:0] WALK_CHUNK_RESET = CHUNK_W'(16);

  logic [CHUNK_W-1:0] walk_chunk_q;
  logic [ WORD_W-1:0] walk_chunk_new;
  logic [ WORD_W-1:0] walk_read_value;

  assign walk_chunk_new = merge_bytes(WORD_W'(walk_chunk_q), wdata_i, wstrb_i);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_chunk_q <= WALK_CHUNK_RESET;
    end else if (write_i && write_offset_i == REG_WALK_CHUNK) begin
      walk_chunk_q <= walk_chunk_new[CHUNK_W-1:0];
    end
  end

  assign walk_chunk_o = (walk_chunk_q == '0) ? CHUNK_W'(1) : walk_chunk_q;
  assign walk_read_value = (read_offset_i == REG_WALK_CHUNK) ? WORD_W'(walk_chunk_q) : '0;

  assign read_value_o = scrub_read_value | ctr_read_value | walk_read_value;

  logic unused_ok;
  assign unused_ok = ^{ctr_vrf_new[WORD_W-1:VRF_W], walk_chunk_new[WORD_W-1:CHUNK_W]};

  // ASSERTIONS
  // The reset in disable iff looks like a synchronous use of rst_n to lint.
  // verilator lint_off SYNCASYNCNET
`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) ctr_request_i |-> !ctr_valid_q)
  else $error("hem_host_maint_regs: counter request while another waits for its answer");

  assert property (@(posedge clk) disable iff (!rst_n)
      ctr_valid_o && !ctr_answer |=> ctr_valid_o && $stable(
      {ctr_vrf_o, ctr_clear_o}
  ))
  else $error("hem_host_maint_regs: counter request not held");
`endif
  // verilator lint_on SYNCASYNCNET

endmodule
