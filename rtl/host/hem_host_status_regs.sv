// Interrupt, status, map and ECC registers of the AXI4-Lite port.
module hem_host_status_regs
  import hem_pkg::*;
  import hem_host_regs_pkg::*;
#(
    parameter hem_cfg_t CFG = HEM_CFG_FULL,
    localparam int unsigned P = CFG.partitions
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                write_i,
    input  logic             [GLOBAL_OFF_W-1:0] write_offset_i,
    input  logic             [      WORD_W-1:0] wdata_i,
    input  logic             [             3:0] wstrb_i,
    input  logic             [GLOBAL_OFF_W-1:0] read_offset_i,
    output logic             [      WORD_W-1:0] read_value_o,
    input  logic                                init_done_i,
    input  hem_ring_status_t [           P-1:0] ring_status_i,
    output logic             [    WEIGHT_W-1:0] max_weight_o,
    output logic             [             7:0] scrub_period_o,
    input  logic                                scrub_event_i,
    output logic             [       VRF_W-1:0] map_vrf_o,
    input  logic                                map_request_i,
    input  hem_map_rsp_t                        map_wr_i,
    input  logic                                acct_answer_i,
    input  logic                                acct_write_refused_i,
    // lookup-path ECC
    input  hem_ecc_log_t                        ecc_log_i,
    input  logic             [ ECC_COUNT_W-1:0] ecc_corrected_i,
    input  logic             [ ECC_COUNT_W-1:0] ecc_uncorrectable_i,
    input  logic                                ecc_error_event_i,
    output logic                                ecc_log_clear_o,
    output logic                                ecc_corrected_clear_o,
    output logic                                ecc_uncorrectable_clear_o,
    output logic             [       VRF_W-1:0] fault_select_o,
    input  logic                                fault_selected_i,
    input  logic             [         VRF_W:0] fault_count_i,
    input  hem_vrf_use_t                        fault_event_i,
    output hem_vrf_use_t                        fault_clear_o,
    output logic                                irq_o
);

  // GLOBAL REGISTERS
  logic [   IRQ_W-1:0] irq_status_q;
  logic [   IRQ_W-1:0] irq_enable_q;
  logic [WEIGHT_W-1:0] max_weight_q;
  logic [         7:0] scrub_period_q;
  logic [   VRF_W-1:0] map_vrf_q;
  logic                map_refused_q;
  logic [   VRF_W-1:0] fault_vrf_q;
  logic [   IRQ_W-1:0] irq_set;
  logic [   IRQ_W-1:0] irq_clear;
  logic [  WORD_W-1:0] global_old;
  logic [  WORD_W-1:0] global_new;
  logic                map_answer;
  logic                cpl_any;
  logic                error_any;
  logic [       P-1:0] stopped;

  always_comb begin
    cpl_any   = 1'b0;
    error_any = 1'b0;
    for (int unsigned p = 0; p < P; p++) begin
      cpl_any    = cpl_any || ring_status_i[p].cpl_event;
      error_any  = error_any || ring_status_i[p].error_event;
      stopped[p] = ring_status_i[p].stopped;
    end
  end

  assign map_answer = map_request_i && map_wr_i.valid;

  always_comb begin
    irq_set                   = '0;
    irq_set[IRQ_CPL]          = cpl_any;
    irq_set[IRQ_RING_ERROR]   = error_any;
    irq_set[IRQ_MAP_REFUSED]  = map_answer && !map_wr_i.ok;
    irq_set[IRQ_ECC]          = ecc_error_event_i;
    irq_set[IRQ_RESV_REFUSED] = acct_answer_i && acct_write_refused_i;
    irq_set[IRQ_SCRUB]        = scrub_event_i;
    irq_set[IRQ_FAULT]        = fault_event_i.valid;
  end

  always_comb begin
    global_old = '0;
    case (write_offset_i)
      REG_IRQ_ENABLE:   global_old = WORD_W'(irq_enable_q);
      REG_MAX_WEIGHT:   global_old = WORD_W'(max_weight_q);
      REG_SCRUB_PERIOD: global_old = WORD_W'(scrub_period_q);
      REG_MAP_VRF:      global_old = WORD_W'(map_vrf_q);
      REG_FAULT_VRF:    global_old = WORD_W'(fault_vrf_q);
      default:          global_old = '0;
    endcase
  end

  assign global_new = merge_bytes(global_old, wdata_i, wstrb_i);

  // A period of 1 would give the scrubber every frame, so it is stored as 2.
  function automatic logic [7:0] scrub_period(logic [7:0] value);
    return (value == 8'd1) ? 8'd2 : value;
  endfunction
  assign irq_clear = (write_i && write_offset_i == REG_IRQ_STATUS && wstrb_i[0])
      ? wdata_i[IRQ_W-1:0] : '0;

  // A status event in the same cycle as its clear leaves the bit set.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q   <= '0;
      irq_enable_q   <= '0;
      max_weight_q   <= WEIGHT_W'(1);
      scrub_period_q <= 8'd16;
      map_vrf_q      <= '0;
      map_refused_q  <= 1'b0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;

      if (write_i) begin
        case (write_offset_i)
          REG_IRQ_ENABLE:   irq_enable_q <= global_new[IRQ_W-1:0];
          REG_MAX_WEIGHT:   max_weight_q <= global_new[WEIGHT_W-1:0];
          REG_SCRUB_PERIOD: scrub_period_q <= scrub_period(global_new[7:0]);
          REG_MAP_VRF:      map_vrf_q <= global_new[VRF_W-1:0];
          default:          ;
        endcase
      end

      if (map_answer) begin
        map_refused_q <= !map_wr_i.ok;
      end
    end
  end

  assign irq_o = |(irq_status_q & irq_enable_q);
  assign max_weight_o = (max_weight_q == '0) ? WEIGHT_W'(1) : max_weight_q;
  assign scrub_period_o = scrub_period_q;
  assign map_vrf_o = map_vrf_q;

  // ECC REGISTERS
  // A write to a count clears it, whatever the data. Log and fault flag clear
  // on a one in bit 0.
  hem_vrf_use_t fault_last_q;
  logic         ecc_write;

  assign ecc_write = write_i && wstrb_i[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fault_vrf_q               <= '0;
      fault_last_q              <= '0;
      ecc_log_clear_o           <= 1'b0;
      ecc_corrected_clear_o     <= 1'b0;
      ecc_uncorrectable_clear_o <= 1'b0;
      fault_clear_o             <= '0;
    end else begin
      if (write_i && write_offset_i == REG_FAULT_VRF) begin
        fault_vrf_q <= global_new[VRF_W-1:0];
      end
      if (fault_event_i.valid) begin
        fault_last_q <= fault_event_i;
      end
      ecc_log_clear_o <= ecc_write && write_offset_i == REG_ECC_LOG_STATUS && wdata_i[0];
      ecc_corrected_clear_o <= ecc_write && write_offset_i == REG_ECC_CORRECTED;
      ecc_uncorrectable_clear_o <= ecc_write && write_offset_i == REG_ECC_UNCORRECTABLE;
      fault_clear_o <= '{
          valid: ecc_write && write_offset_i == REG_FAULT_STATUS && wdata_i[0],
          vrf: fault_vrf_q
      };
    end
  end

  assign fault_select_o = fault_vrf_q;

  // READ
  always_comb begin
    case (read_offset_i)
      REG_ID:                read_value_o = BLOCK_ID;
      REG_VRFS:              read_value_o = WORD_W'(CFG.vrfs);
      REG_PARTITIONS:        read_value_o = WORD_W'(CFG.partitions);
      REG_STATUS:            read_value_o = WORD_W'(init_done_i);
      REG_IRQ_STATUS:        read_value_o = WORD_W'(irq_status_q);
      REG_IRQ_ENABLE:        read_value_o = WORD_W'(irq_enable_q);
      REG_MAX_WEIGHT:        read_value_o = WORD_W'(max_weight_q);
      REG_SCRUB_PERIOD:      read_value_o = WORD_W'(scrub_period_q);
      REG_MAP_VRF:           read_value_o = WORD_W'(map_vrf_q);
      REG_MAP_STATUS:        read_value_o = WORD_W'({map_refused_q, 1'b0});
      REG_RING_STOPPED:      read_value_o = WORD_W'(stopped);
      REG_ECC_LOG_STATUS: begin
        read_value_o = WORD_W'({
          ecc_log_i.source, 3'b000, ecc_log_i.replica, 2'b00, ecc_log_i.overflow, ecc_log_i.valid
        });
      end
      REG_ECC_LOG_WORD:      read_value_o = WORD_W'(ecc_log_i.word);
      REG_ECC_LOG_SYNDROME: begin
        read_value_o = WORD_W'({ecc_log_i.granule, 7'b0, ecc_log_i.syndrome});
      end
      REG_ECC_CORRECTED:     read_value_o = WORD_W'(ecc_corrected_i);
      REG_ECC_UNCORRECTABLE: read_value_o = WORD_W'(ecc_uncorrectable_i);
      REG_FAULT_VRF:         read_value_o = WORD_W'(fault_vrf_q);
      REG_FAULT_STATUS:      read_value_o = WORD_W'({fault_count_i, 15'b0, fault_selected_i});
      REG_FAULT_LAST:        read_value_o = {fault_last_q.valid, 19'b0, fault_last_q.vrf};
      default:               read_value_o = '0;
    endcase
  end

  logic unused_ok;
  assign unused_ok = ^{global_new[WORD_W-1:VRF_W], map_wr_i.partition, map_wr_i.faulted};

  // ASSERTIONS
  // The reset in disable iff looks like a synchronous use of rst_n to lint.
  // verilator lint_off SYNCASYNCNET
`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) irq_o |-> irq_status_q != '0)
  else $error("hem_host_status_regs: interrupt with no status bit set");

  assert property (@(posedge clk) disable iff (!rst_n) (irq_set & ~irq_clear) != '0 |=> irq_status_q != '0)
  else $error("hem_host_status_regs: status event lost");

  assert property (@(posedge clk) disable iff (!rst_n) scrub_period_q != 8'd1)
  else $error("hem_host_status_regs: scrub period of 1 stored");
`endif
  // verilator lint_on SYNCASYNCNET

endmodule
